// Library helper functions
package kls_lib_pkg;

  // Give an index at least one bit
  function automatic int unsigned kls_index_width(int unsigned count);
    return (count > 1) ? unsigned'($clog2(count)) : 1;
  endfunction

  // Bound the SECDED code
  localparam int unsigned SecdedMaxDataWidth = 128;
  localparam int unsigned SecdedMaxCheckWidth = 9;

  typedef logic [SecdedMaxCheckWidth-1:0] secded_column_t;
  typedef logic [SecdedMaxDataWidth-1:0][SecdedMaxCheckWidth-1:0] secded_matrix_t;

  // Count the check bits of a Hsiao code, as many as extended Hamming needs
  function automatic int unsigned kls_secded_check_width(int unsigned data_width);
    int unsigned hamming_bits;
    hamming_bits = 2;
    for (int unsigned bits = 8; bits >= 2; bits--) begin
      if ((1 << bits) >= data_width + bits + 1) begin
        hamming_bits = bits;
      end
    end
    return hamming_bits + 1;
  endfunction

  // Count the ones of a check column
  function automatic int unsigned kls_popcount(secded_column_t value);
    int unsigned ones;
    ones = 0;
    for (int unsigned bit_index = 0; bit_index < SecdedMaxCheckWidth; bit_index++) begin
      ones += 32'(value[bit_index]);
    end
    return ones;
  endfunction

  // Build the check columns of all data bits
  // Columns are the odd-weight values of three or more ones, lightest first and then in increasing
  // order, so every single error gives an odd syndrome and every double error an even one.
  function automatic secded_matrix_t kls_secded_matrix(int unsigned data_width);
    int unsigned check_width;
    int unsigned seen;
    secded_matrix_t matrix;
    check_width = kls_secded_check_width(data_width);
    seen = 0;
    matrix = '0;
    for (int unsigned weight = 3; weight <= check_width; weight += 2) begin
      for (int unsigned value = 0; value < (1 << check_width); value++) begin
        if (seen < data_width && kls_popcount(secded_column_t'(value)) == weight) begin
          matrix[seen] = secded_column_t'(value);
          seen++;
        end
      end
    end
    return matrix;
  endfunction

  // Keep arrays up to this size in flip-flops
  localparam int unsigned RamFlopMaxBits = 4096;

  // List the platform memory macros by port kind
  typedef enum int unsigned {
    Fakeram7x2048x39,
    Fakeram7x256x256,
    Fakeram7x256x32,
    Fakeram7x128x64,
    Fakeregfile128x64,
    Fakeregfile64x64,
    Fakeregfile32x46
  } ram_macro_e;

  localparam ram_macro_e RamFirst1rw = Fakeram7x2048x39;
  localparam ram_macro_e RamLast1rw = Fakeram7x128x64;
  localparam ram_macro_e RamFirst1r1w = Fakeregfile128x64;
  localparam ram_macro_e RamLast1r1w = Fakeregfile32x46;

  // Give words and bits of each macro
  function automatic int unsigned kls_ram_macro_depth(ram_macro_e macro);
    case (macro)
      Fakeram7x2048x39: return 2048;
      Fakeram7x256x256: return 256;
      Fakeram7x256x32: return 256;
      Fakeram7x128x64: return 128;
      Fakeregfile128x64: return 128;
      Fakeregfile64x64: return 64;
      Fakeregfile32x46: return 32;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned kls_ram_macro_width(ram_macro_e macro);
    case (macro)
      Fakeram7x2048x39: return 39;
      Fakeram7x256x256: return 256;
      Fakeram7x256x32: return 32;
      Fakeram7x128x64: return 64;
      Fakeregfile128x64: return 64;
      Fakeregfile64x64: return 64;
      Fakeregfile32x46: return 46;
      default: return 0;
    endcase
  endfunction

  // Give the outline in nanometres, from the LEF files
  function automatic longint unsigned kls_ram_macro_size_x(ram_macro_e macro);
    case (macro)
      Fakeram7x2048x39: return 20330;
      Fakeram7x256x256: return 33250;
      Fakeram7x256x32: return 8360;
      Fakeram7x128x64: return 16720;
      Fakeregfile128x64: return 8360;
      Fakeregfile64x64: return 8360;
      Fakeregfile32x46: return 6080;
      default: return 0;
    endcase
  endfunction

  function automatic longint unsigned kls_ram_macro_size_y(ram_macro_e macro);
    case (macro)
      Fakeram7x2048x39: return 166600;
      Fakeram7x256x256: return 84000;
      Fakeram7x256x32: return 42000;
      Fakeram7x128x64: return 21600;
      Fakeregfile128x64: return 33600;
      Fakeregfile64x64: return 28000;
      Fakeregfile32x46: return 16800;
      default: return 0;
    endcase
  endfunction

  // Leave a placement halo on each side, in nanometres
  localparam longint unsigned RamMacroHalo = 2000;

  // Measure one macro with its halo
  function automatic longint unsigned kls_ram_macro_footprint(ram_macro_e macro);
    return (kls_ram_macro_size_x(macro) + 2 * RamMacroHalo) *
        (kls_ram_macro_size_y(macro) + 2 * RamMacroHalo);
  endfunction

  // Count tile rows and columns of an array
  function automatic int unsigned kls_ram_rows(ram_macro_e macro, int unsigned depth);
    return (depth + kls_ram_macro_depth(macro) - 1) / kls_ram_macro_depth(macro);
  endfunction

  function automatic int unsigned kls_ram_columns(ram_macro_e macro, int unsigned width);
    return (width + kls_ram_macro_width(macro) - 1) / kls_ram_macro_width(macro);
  endfunction

  // Pick the macro whose tiles take the least area with their halos
  function automatic ram_macro_e kls_ram_pick(ram_macro_e first, ram_macro_e last,
                                              int unsigned depth, int unsigned width);
    ram_macro_e macro;
    ram_macro_e best;
    longint unsigned best_area;
    longint unsigned area;
    best = first;
    best_area = '1;
    for (int unsigned index = 32'(first); index <= 32'(last); index++) begin
      macro = ram_macro_e'(index);
      area = 64'(kls_ram_rows(macro, depth)) * 64'(kls_ram_columns(macro, width)) *
          kls_ram_macro_footprint(macro);
      if (area < best_area) begin
        best = macro;
        best_area = area;
      end
    end
    return best;
  endfunction

  // Pick among the macros of one port kind
  function automatic ram_macro_e kls_ram_1rw_macro(int unsigned depth, int unsigned width);
    return kls_ram_pick(RamFirst1rw, RamLast1rw, depth, width);
  endfunction

  function automatic ram_macro_e kls_ram_1r1w_macro(int unsigned depth, int unsigned width);
    return kls_ram_pick(RamFirst1r1w, RamLast1r1w, depth, width);
  endfunction

endpackage
