// Core response outputs, full build
`include "kls_types.svh"

module kls_rsp_out_full
  import kls_llc_full_pkg::*;
#(
    localparam kls_pkg::kls_cfg_t Cfg = kls_llc_full_pkg::Cfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Slot reservations at S3
    output logic data_avail_o,
    output logic rsp_avail_o,
    input  logic data_reserve_i,
    input  logic rsp_reserve_i,

    // Hit data from S5
    input logic                                                  hit_valid_i,
    input kls_pkg::core_data_e                                   hit_resp_i,
    input logic                                                  hit_no_alloc_i,
    input logic                [   kls_pkg::core_width(Cfg)-1:0] hit_core_i,
    input logic                [           Cfg.txn_id_width-1:0] hit_txn_i,
    input logic                [kls_pkg::tracker_width(Cfg)-1:0] hit_trk_i,
    input logic                [         kls_pkg::LineWidth-1:0] hit_data_i,
    input logic                [      kls_pkg::BeatsPerLine-1:0] hit_poison_i,

    // Dataless responses from S5
    input logic                                                 rsp_valid_i,
    input kls_pkg::core_rsp_e                                   rsp_type_i,
    input logic               [   kls_pkg::core_width(Cfg)-1:0] rsp_core_i,
    input logic               [           Cfg.txn_id_width-1:0] rsp_txn_i,
    input logic               [kls_pkg::tracker_width(Cfg)-1:0] rsp_trk_i,

    // Pulls from the trackers
    input  logic                                   pull_valid_i,
    input  logic [   kls_pkg::core_width(Cfg)-1:0] pull_core_i,
    input  logic [           Cfg.txn_id_width-1:0] pull_txn_i,
    input  logic [kls_pkg::tracker_width(Cfg)-1:0] pull_trk_i,
    output logic                                   pull_ready_o,

    // Miss lines from the trackers
    input  logic                                                  miss_valid_i,
    input  kls_pkg::core_data_e                                   miss_resp_i,
    input  logic                                                  miss_no_alloc_i,
    input  logic                [   kls_pkg::core_width(Cfg)-1:0] miss_core_i,
    input  logic                [           Cfg.txn_id_width-1:0] miss_txn_i,
    input  logic                [kls_pkg::tracker_width(Cfg)-1:0] miss_trk_i,
    output logic                                                  miss_ready_o,

    // Line buffer read port
    output logic [kls_pkg::tracker_width(Cfg)-1:0] lb_trk_o,
    input  logic [         kls_pkg::LineWidth-1:0] lb_data_i,
    input  logic [      kls_pkg::BeatsPerLine-1:0] lb_poison_i,

    // Core response channel
    output logic      core_rsp_valid_o,
    output core_rsp_t core_rsp_o,
    input  logic      core_rsp_ready_i,

    // Core data channel
    output logic       core_data_valid_o,
    output core_data_t core_data_o,
    input  logic       core_data_ready_i
);

  kls_rsp_out #(
      .Cfg        (Cfg),
      .core_rsp_t (core_rsp_t),
      .core_data_t(core_data_t)
  ) u_rsp_out (
      .*
  );

endmodule
