// Ingress, full build
`include "kls_types.svh"

module kls_ingress_full
  import kls_llc_full_pkg::*;
#(
    localparam kls_pkg::kls_cfg_t Cfg = kls_llc_full_pkg::Cfg
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                           core_req_valid_i,
    input  core_req_t                      core_req_i,
    output logic      [Cfg.partitions-1:0] core_req_ready_o,
    input  logic                           io_req_valid_i,
    input  io_req_t                        io_req_i,
    output logic      [Cfg.partitions-1:0] io_req_ready_o,

    input logic      enable_i,
    input logic      init_done_i,
    input part_cfg_t part_cfg_i [Cfg.partitions],

    input  logic                                     free_valid_i,
    input  logic   [kls_pkg::tracker_width(Cfg)-1:0] free_tracker_i,
    input  logic                                     maint_busy_i,
    input  logic   [             Cfg.partitions-1:0] pool_available_i,
    output logic                                     admit_valid_o,
    output admit_t                                   admit_o,
    input  logic                                     retire_valid_i,
    input  logic   [   kls_pkg::part_width(Cfg)-1:0] retire_part_i,

    output logic          error_valid_o,
    output kls_pkg::err_e error_o
);

  kls_ingress #(
      .Cfg       (Cfg),
      .core_req_t(core_req_t),
      .io_req_t  (io_req_t),
      .part_cfg_t(part_cfg_t),
      .admit_t   (admit_t)
  ) u_ingress (
      .*
  );

endmodule
