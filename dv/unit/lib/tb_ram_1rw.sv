// Single-port RAM testbench
module tb_ram_1rw;

  localparam int unsigned Configs = 8;
  localparam int unsigned DepthList[Configs] = '{16384, 8192, 1024, 3000, 256, 256, 128, 64};
  localparam int unsigned WidthList[Configs] = '{288, 288, 256, 40, 64, 32, 32, 32};
  localparam int unsigned Operations = 6000;
  localparam int unsigned PoolSize = 64;
  localparam int unsigned MaxWidth = 1024;

  logic        clk = 1'b0;
  int unsigned errors = 0;
  bit          finished   [Configs];

  always #5 clk = ~clk;

  // Report a failed check
  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors <= 10) begin
        $error("tb_ram_1rw: %s", message);
      end
    end
  endfunction

  // Draw random data of any width
  function automatic logic [MaxWidth-1:0] random_word();
    logic [MaxWidth-1:0] word;
    for (int unsigned chunk = 0; chunk < MaxWidth / 32; chunk++) begin
      word[chunk*32+:32] = $urandom;
    end
    return word;
  endfunction

  for (genvar config_index = 0; config_index < Configs; config_index++) begin : gen_config
    localparam int unsigned Depth = DepthList[config_index];
    localparam int unsigned Width = WidthList[config_index];
    localparam int unsigned AddrWidth = kls_lib_pkg::kls_index_width(Depth);
    localparam bit Tiled = Depth * Width > kls_lib_pkg::RamFlopMaxBits;
    localparam kls_lib_pkg::ram_macro_e Macro = kls_lib_pkg::kls_ram_1rw_macro(Depth, Width);
    localparam int unsigned MacroDepth = Tiled ? kls_lib_pkg::kls_ram_macro_depth(Macro) : Depth;
    localparam int unsigned Rows = Tiled ? kls_lib_pkg::kls_ram_rows(Macro, Depth) : 1;
    localparam int unsigned Columns = Tiled ? kls_lib_pkg::kls_ram_columns(Macro, Width) : 1;

    logic                 req;
    logic                 we;
    logic [AddrWidth-1:0] addr;
    logic [    Width-1:0] wdata;
    logic [    Width-1:0] rdata;

    kls_ram_1rw #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk_i  (clk),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );

    // Drive at the falling edge and check the read of the edge before
    initial begin
      logic [Width-1:0] model[int unsigned];
      int unsigned pool[PoolSize];
      int unsigned row_reads[Rows];
      int unsigned row_words;
      logic [Width-1:0] expected;
      bit expected_known;
      int unsigned checked_reads;
      int unsigned held_cycles;
      req = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      expected = '0;
      expected_known = 1'b0;
      checked_reads = 0;
      held_cycles = 0;
      foreach (row_reads[row]) row_reads[row] = 0;

      // Pick addresses in every row, with both ends of the array
      foreach (pool[slot]) begin
        pool[slot] = $urandom_range(Depth - 1);
      end
      pool[0] = 0;
      pool[1] = Depth - 1;
      for (int unsigned row = 0; row < Rows && row + 2 < PoolSize; row++) begin
        row_words = (Depth - row * MacroDepth < MacroDepth) ? Depth - row * MacroDepth : MacroDepth;
        pool[row+2] = row * MacroDepth + $urandom_range(row_words - 1);
      end

      for (int unsigned operation = 0; operation < Operations; operation++) begin
        @(negedge clk);
        if (expected_known) begin
          check(rdata == expected, $sformatf(
                "%0dx%0d operation %0d: read %h, expected %h",
                Depth,
                Width,
                operation,
                rdata,
                expected
                ));
          held_cycles += int'(!(req && !we));
        end

        // Read, write or stay idle
        req = ($urandom_range(9) < 8);
        we = ($urandom_range(1) == 0);
        addr = AddrWidth'(pool[$urandom_range(PoolSize-1)]);
        wdata = random_word() [Width-1:0];
        if (req && we) begin
          model[addr] = wdata;
        end else if (req) begin
          expected_known = model.exists(addr);
          if (expected_known) begin
            expected = model[addr];
            checked_reads++;
            row_reads[addr/MacroDepth]++;
          end
        end
      end

      @(negedge clk);
      req = 1'b0;
      foreach (row_reads[row]) begin
        check(row_reads[row] > 0, $sformatf("%0dx%0d: no checked read in row %0d", Depth, Width, row
              ));
      end
      check(held_cycles > 0, $sformatf("%0dx%0d: hold never checked", Depth, Width));
      if (Tiled) begin
        $display("tb_ram_1rw: %0dx%0d on %s, %0d rows x %0d columns, %0d reads checked", Depth,
                 Width, Macro.name(), Rows, Columns, checked_reads);
      end else begin
        $display("tb_ram_1rw: %0dx%0d in flip-flops, %0d reads checked", Depth, Width,
                 checked_reads);
      end
      finished[config_index] = 1'b1;
    end
  end

  // Wait for every size, with a watchdog
  initial begin
    repeat (Operations + 10) @(posedge clk);
    check(finished.sum() with (int'(item)) == Configs, "watchdog expired");
    if (errors == 0) begin
      $display("tb_ram_1rw: PASS");
    end else begin
      $error("tb_ram_1rw: FAIL, %0d checks failed", errors);
    end
    $finish;
  end

endmodule
