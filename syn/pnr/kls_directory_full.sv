// Directory snoop unit, full build
`include "kls_types.svh"

module kls_directory_full
  import kls_llc_full_pkg::*;
#(
    localparam kls_pkg::kls_cfg_t Cfg = kls_llc_full_pkg::Cfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Snoops from S4
    output logic                                                       snp_avail_o,
    input  logic             [                                    1:0] snp_held_i,
    input  logic                                                       snp_send_valid_i,
    input  kls_pkg::snp_op_e                                           snp_send_op_i,
    input  logic             [      kls_pkg::line_addr_width(Cfg)-1:0] snp_send_addr_i,
    input  logic             [                          Cfg.cores-1:0] snp_send_targets_i,
    input  logic                                                       snp_send_owner_i,
    input  logic             [        kls_pkg::tracker_width(Cfg)-1:0] snp_send_trk_i,
    input  logic                                                       snp_send_to_wb_i,
    input  logic             [kls_pkg::clog2_min1(Cfg.wb_entries)-1:0] snp_send_wb_idx_i,

    // Completions toward the trackers
    output logic                                   acks_done_valid_o,
    output logic [kls_pkg::tracker_width(Cfg)-1:0] acks_done_trk_o,
    output logic                                   acks_done_data_o,
    output logic                                   compack_valid_o,
    output logic [kls_pkg::tracker_width(Cfg)-1:0] compack_trk_o,
    output logic                                   compack_data_o,
    input  logic [               Cfg.trackers-1:0] compack_expected_i,

    // Snoop channel
    output logic     snp_valid_o,
    output snp_req_t snp_o,
    input  logic     snp_ready_i,

    // Ack channel
    input logic     snp_ack_valid_i,
    input snp_ack_t snp_ack_i,

    // Ack data to the line buffer
    output logic                                   lb_ack_valid_o,
    output logic [kls_pkg::tracker_width(Cfg)-1:0] lb_ack_trk_o,
    output logic [         kls_pkg::LineWidth-1:0] lb_ack_data_o,
    output logic [      kls_pkg::BeatsPerLine-1:0] lb_ack_poison_o,

    // Ack data to a writeback entry
    output logic                                           wb_ack_valid_o,
    output logic [kls_pkg::clog2_min1(Cfg.wb_entries)-1:0] wb_ack_idx_o,
    output logic [                 kls_pkg::LineWidth-1:0] wb_ack_data_o,
    output logic [              kls_pkg::BeatsPerLine-1:0] wb_ack_poison_o,

    // Errors
    output logic          error_valid_o,
    output kls_pkg::err_e error_o
);

  kls_directory #(
      .Cfg(Cfg),
      .snp_req_t(snp_req_t),
      .snp_ack_t(snp_ack_t)
  ) u_directory (
      .*
  );

endmodule
