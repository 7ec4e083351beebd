// Single-port RAM
module kls_ram_1rw #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = kls_lib_pkg::kls_index_width(Depth)
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  localparam int unsigned ArrayBits = Depth * Width;

  if (ArrayBits <= kls_lib_pkg::RamFlopMaxBits) begin : gen_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    // Write or read one entry
    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : gen_macros
    localparam kls_lib_pkg::ram_macro_e Macro = kls_lib_pkg::kls_ram_1rw_macro(Depth, Width);
    localparam int unsigned MacroDepth = kls_lib_pkg::kls_ram_macro_depth(Macro);
    localparam int unsigned MacroWidth = kls_lib_pkg::kls_ram_macro_width(Macro);
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Rows = kls_lib_pkg::kls_ram_rows(Macro, Depth);
    localparam int unsigned Columns = kls_lib_pkg::kls_ram_columns(Macro, Width);
    localparam int unsigned RowWidth = kls_lib_pkg::kls_index_width(Rows);
    localparam int unsigned PaddedWidth = Columns * MacroWidth;

    logic [      RowWidth-1:0] row;
    logic [      RowWidth-1:0] read_row_q;
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [   PaddedWidth-1:0] wdata_padded;
    logic [   PaddedWidth-1:0] row_rdata    [Rows];
    logic [   PaddedWidth-1:0] rdata_padded;

    // Split the address into row and macro address
    if (Rows > 1) begin : gen_rows
      assign row = addr_i[AddrWidth-1:MacroAddrWidth];
      assign macro_addr = addr_i[MacroAddrWidth-1:0];
    end else begin : gen_one_row
      assign row = '0;
      assign macro_addr = MacroAddrWidth'(addr_i);
    end

    always_comb begin
      wdata_padded = '0;
      wdata_padded[Width-1:0] = wdata_i;
    end

    // Remember the row of the last read
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_row_q <= row;
      end
    end

    // Place the macro tiles
    for (genvar row_index = 0; row_index < Rows; row_index++) begin : gen_row
      localparam int unsigned RowNumber = row_index;

      logic row_enable;

      assign row_enable = req_i && (row == RowWidth'(RowNumber));

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_padded[column*MacroWidth+:MacroWidth];
        assign row_rdata[row_index][column*MacroWidth+:MacroWidth] = tile_rdata;

        case (Macro)
          kls_lib_pkg::Fakeram7x2048x39: begin : gen_fakeram7_2048x39
            fakeram7_2048x39 u_macro (
                .clk   (clk_i),
                .ce_in (row_enable),
                .we_in (we_i),
                .addr_in(macro_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          kls_lib_pkg::Fakeram7x256x256: begin : gen_fakeram7_256x256
            fakeram7_256x256 u_macro (
                .clk   (clk_i),
                .ce_in (row_enable),
                .we_in (we_i),
                .addr_in(macro_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          kls_lib_pkg::Fakeram7x256x32: begin : gen_fakeram7_256x32
            fakeram7_256x32 u_macro (
                .clk   (clk_i),
                .ce_in (row_enable),
                .we_in (we_i),
                .addr_in(macro_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          kls_lib_pkg::Fakeram7x128x64: begin : gen_fakeram7_128x64
            fakeram7_128x64 u_macro (
                .clk   (clk_i),
                .ce_in (row_enable),
                .we_in (we_i),
                .addr_in(macro_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          default:
          begin : gen_unknown
            $error("kls_ram_1rw: no model for macro %0d", Macro);
          end
        endcase
      end
    end

    // Select the row that was read
    // A single row is taken as it is, because its one-bit row register could name a second row.
    if (Rows > 1) begin : gen_row_select
      assign rdata_padded = row_rdata[read_row_q];
    end else begin : gen_row_direct
      logic unused_read_row;
      assign unused_read_row = read_row_q;
      assign rdata_padded = row_rdata[0];
    end
    assign rdata_o = rdata_padded[Width-1:0];

    if (PaddedWidth > Width) begin : gen_padding
      logic unused_padding;
      assign unused_padding = ^rdata_padded[PaddedWidth-1:Width];
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}))
  else $error("kls_ram_1rw: unknown write enable or address");

  if (Depth < (1 << AddrWidth)) begin : gen_range_check
    assert property (@(posedge clk_i) req_i |-> addr_i < AddrWidth'(Depth))
    else $error("kls_ram_1rw: address %0d past depth %0d", addr_i, Depth);
  end
`endif

endmodule
