// Data array, full build
`include "kls_types.svh"

module kls_data_array_full
  import kls_llc_full_pkg::*;
#(
    localparam kls_pkg::kls_cfg_t Cfg = kls_llc_full_pkg::Cfg,
    localparam int unsigned RowWidth = kls_pkg::set_width(Cfg) + kls_pkg::way_width(Cfg)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             req_i,
    input  logic                             we_i,
    input  logic [             RowWidth-1:0] row_i,
    input  logic [   kls_pkg::LineWidth-1:0] wdata_i,
    output logic [   kls_pkg::LineWidth-1:0] rdata_o,
    output logic                             corrected_o,
    output logic [kls_pkg::BeatsPerLine-1:0] uncorrectable_o,
    output logic [             RowWidth-1:0] error_row_o
);

  kls_data_array #(.Cfg(Cfg)) u_data_array (.*);

endmodule
