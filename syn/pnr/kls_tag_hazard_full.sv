// Tag hazard check, full build
`include "kls_types.svh"

module kls_tag_hazard_full
  import kls_llc_full_pkg::*;
#(
    localparam kls_pkg::kls_cfg_t Cfg = kls_llc_full_pkg::Cfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Pass in S3 and the end of the initialization sweep
    input logic valid_i,
    input logic init_done_i,

    input logic                                     lookup_i,
    input logic                                     hit_i,
    input logic                                     fill_i,
    input logic [kls_pkg::line_addr_width(Cfg)-1:0] line_i,

    // Victims of trackers, of S5 and the cycle after, and of S4
    input logic [                 Cfg.trackers-1:0] victim_match_i,
    input logic                                     later_victim_i,
    input logic [  kls_pkg::tracker_width(Cfg)-1:0] later_owner_i,
    input logic                                     ahead_victim_i,
    input logic [kls_pkg::line_addr_width(Cfg)-1:0] ahead_victim_addr_i,
    input logic [  kls_pkg::tracker_width(Cfg)-1:0] ahead_tracker_i,
    input logic [           Cfg.pending_writes-1:0] pending_i,
    input logic                                     wb_hit_i,
    input logic                                     forward_i,
    input logic                                     wb_freed_i,

    // Resources the pass needs and what is free
    input logic data_rsp_i,
    input logic comp_rsp_i,
    input logic need_snoop_i,
    input logic need_wb_evict_i,
    input logic need_wb_other_i,
    input logic data_avail_i,
    input logic rsp_avail_i,
    input logic snp_avail_i,
    input logic wb_avail_evict_i,
    input logic wb_avail_other_i,

    output kls_core_pkg::outcome_e                                               outcome_o,
    output kls_core_pkg::sleep_e                                                 sleep_o,
    output logic                   [            kls_pkg::tracker_width(Cfg)-1:0] owner_o,
    output logic                   [kls_pkg::clog2_min1(Cfg.pending_writes)-1:0] pending_idx_o
);

  kls_tag_hazard #(.Cfg(Cfg)) u_tag_hazard (.*);

endmodule
