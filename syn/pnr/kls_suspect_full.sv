// Suspect table, full build
module kls_suspect_full #(
    localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgFull,
    localparam int unsigned Ports = 3,
    localparam int unsigned SetWidth = kls_pkg::set_width(Cfg),
    localparam int unsigned WayWidth = kls_pkg::way_width(Cfg),
    localparam int unsigned IndexWidth = kls_pkg::clog2_min1(Cfg.suspect_entries)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Ports-1:0]               err_valid_i,
    input logic [Ports-1:0][SetWidth-1:0] err_set_i,
    input logic [Ports-1:0][WayWidth-1:0] err_way_i,

    output logic                del_valid_o,
    output logic [SetWidth-1:0] del_set_o,
    output logic [WayWidth-1:0] del_way_o,
    input  logic                del_ready_i,

    output logic                overflow_o,
    output logic [SetWidth-1:0] overflow_set_o,
    output logic [WayWidth-1:0] overflow_way_o,
    output logic [        15:0] overflow_count_o,

    input  logic [IndexWidth-1:0] read_index_i,
    output logic                  read_valid_o,
    output logic [  SetWidth-1:0] read_set_o,
    output logic [  WayWidth-1:0] read_way_o,
    output logic [           1:0] read_count_o,
    output logic                  read_requested_o,
    output logic [           4:0] read_stamp_o
);

  kls_suspect #(
      .Cfg  (Cfg),
      .Ports(Ports)
  ) u_suspect (
      .*
  );

endmodule
