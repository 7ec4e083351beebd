// One-read one-write RAM
module kls_ram_1r1w #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = kls_lib_pkg::kls_index_width(Depth)
) (
    input  logic                 clk_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i
);

  localparam int unsigned ArrayBits = Depth * Width;

  if (ArrayBits <= kls_lib_pkg::RamFlopMaxBits) begin : gen_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    // Read and write one entry each
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : gen_macros
    localparam kls_lib_pkg::ram_macro_e Macro = kls_lib_pkg::kls_ram_1r1w_macro(Depth, Width);
    localparam int unsigned MacroDepth = kls_lib_pkg::kls_ram_macro_depth(Macro);
    localparam int unsigned MacroWidth = kls_lib_pkg::kls_ram_macro_width(Macro);
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Rows = kls_lib_pkg::kls_ram_rows(Macro, Depth);
    localparam int unsigned Columns = kls_lib_pkg::kls_ram_columns(Macro, Width);
    localparam int unsigned RowWidth = kls_lib_pkg::kls_index_width(Rows);
    localparam int unsigned PaddedWidth = Columns * MacroWidth;

    logic [      RowWidth-1:0] read_row;
    logic [      RowWidth-1:0] write_row;
    logic [      RowWidth-1:0] read_row_q;
    logic [MacroAddrWidth-1:0] macro_raddr;
    logic [MacroAddrWidth-1:0] macro_waddr;
    logic [   PaddedWidth-1:0] wdata_padded;
    logic [   PaddedWidth-1:0] row_rdata    [Rows];
    logic [   PaddedWidth-1:0] rdata_padded;

    // Split the addresses into row and macro address
    if (Rows > 1) begin : gen_rows
      assign read_row = raddr_i[AddrWidth-1:MacroAddrWidth];
      assign write_row = waddr_i[AddrWidth-1:MacroAddrWidth];
      assign macro_raddr = raddr_i[MacroAddrWidth-1:0];
      assign macro_waddr = waddr_i[MacroAddrWidth-1:0];
    end else begin : gen_one_row
      assign read_row  = '0;
      assign write_row = '0;
      // Widen the addresses by assignment, since they may already fill the macro
      always_comb begin
        macro_raddr = '0;
        macro_waddr = '0;
        macro_raddr[AddrWidth-1:0] = raddr_i;
        macro_waddr[AddrWidth-1:0] = waddr_i;
      end
    end

    always_comb begin
      wdata_padded = '0;
      wdata_padded[Width-1:0] = wdata_i;
    end

    // Remember the row of the last read
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    // Place the macro tiles
    for (genvar row_index = 0; row_index < Rows; row_index++) begin : gen_row
      localparam int unsigned RowNumber = row_index;

      logic read_enable;
      logic write_enable;

      assign read_enable  = re_i && (read_row == RowWidth'(RowNumber));
      assign write_enable = we_i && (write_row == RowWidth'(RowNumber));

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_padded[column*MacroWidth+:MacroWidth];
        assign row_rdata[row_index][column*MacroWidth+:MacroWidth] = tile_rdata;

        // Tie the bit mask high, because rows are written whole
        case (Macro)
          kls_lib_pkg::Fakeregfile128x64: begin : gen_fakeregfile_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          kls_lib_pkg::Fakeregfile64x64: begin : gen_fakeregfile_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          kls_lib_pkg::Fakeregfile32x46: begin : gen_fakeregfile_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          default:
          begin : gen_unknown
            $error("kls_ram_1r1w: no model for macro %0d", Macro);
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
  assert property (@(posedge clk_i) re_i |-> !$isunknown(raddr_i))
  else $error("kls_ram_1r1w: unknown read address");
  assert property (@(posedge clk_i) we_i |-> !$isunknown(waddr_i))
  else $error("kls_ram_1r1w: unknown write address");

  if (Depth < (1 << AddrWidth)) begin : gen_range_check
    assert property (@(posedge clk_i) re_i |-> raddr_i < AddrWidth'(Depth))
    else $error("kls_ram_1r1w: read address %0d past depth %0d", raddr_i, Depth);
    assert property (@(posedge clk_i) we_i |-> waddr_i < AddrWidth'(Depth))
    else $error("kls_ram_1r1w: write address %0d past depth %0d", waddr_i, Depth);
  end
`endif

endmodule
