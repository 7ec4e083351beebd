// Request trackers, full build
`include "kls_types.svh"
`include "kls_core_types.svh"

// Pass structs of the full build, which the slice core declares inside its body
package kls_tracker_full_pkg;
  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgFull;
  `KLS_SLICE_TYPES(Cfg)
  `KLS_CORE_TYPES(Cfg)
endpackage

module kls_tracker_full
  import kls_llc_full_pkg::*;
  import kls_tracker_full_pkg::issue_t;
  import kls_tracker_full_pkg::report_t;
#(
    localparam kls_pkg::kls_cfg_t Cfg = kls_llc_full_pkg::Cfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Ingress
    output logic                                     free_valid_o,
    output logic   [kls_pkg::tracker_width(Cfg)-1:0] free_tracker_o,
    input  logic                                     admit_valid_i,
    input  admit_t                                   admit_i,
    output logic                                     retire_valid_o,
    output logic   [   kls_pkg::part_width(Cfg)-1:0] retire_part_o,
    output logic   [kls_pkg::tracker_width(Cfg)-1:0] retire_trk_o,

    // Deletion of a line on the maintenance tracker
    input  logic                                     maint_admit_valid_i,
    input  logic [kls_pkg::line_addr_width(Cfg)-1:0] maint_admit_addr_i,
    input  logic [      kls_pkg::way_width(Cfg)-1:0] maint_admit_way_i,
    input  logic [     kls_pkg::part_width(Cfg)-1:0] maint_admit_part_i,
    input  logic                                     maint_admit_evict_i,
    output logic                                     maint_admit_ready_o,

    // Tracker that holds a way, which a deletion waits behind
    input  logic [      kls_pkg::set_width(Cfg)-1:0] holder_set_i,
    input  logic [      kls_pkg::way_width(Cfg)-1:0] holder_way_i,
    output logic                                     holder_valid_o,
    output logic [kls_pkg::line_addr_width(Cfg)-1:0] holder_addr_o,
    output logic [     kls_pkg::part_width(Cfg)-1:0] holder_part_o,
    output logic [                 Cfg.trackers-1:0] holders_o,

    // Entries isolated while held, deleted by the maintenance tracker after their holder retires
    input  logic                                   isolate_valid_i,
    input  logic [    kls_pkg::set_width(Cfg)-1:0] isolate_set_i,
    input  logic [    kls_pkg::way_width(Cfg)-1:0] isolate_way_i,
    output logic                                   pending_valid_o,
    output logic [kls_pkg::tracker_width(Cfg)-1:0] pending_trk_o,
    output logic [    kls_pkg::set_width(Cfg)-1:0] pending_set_o,
    output logic [    kls_pkg::way_width(Cfg)-1:0] pending_way_o,
    input  logic                                   pending_take_i,
    input  logic                                   keep_valid_i,
    input  logic [kls_pkg::tracker_width(Cfg)-1:0] keep_trk_i,

    // Way that the retiring tracker held
    output logic                               retire_hold_o,
    output logic [kls_pkg::set_width(Cfg)-1:0] retire_set_o,
    output logic [kls_pkg::way_width(Cfg)-1:0] retire_way_o,

    // Read whose corrected line is not yet written back
    input logic                                   retire_hold_valid_i,
    input logic [kls_pkg::tracker_width(Cfg)-1:0] retire_hold_trk_i,

    // Passes to the tag pipeline, in turns of each partition's weight
    input  logic   [Cfg.partitions-1:0][3:0] weight_i,
    output logic                             issue_valid_o,
    output issue_t                           issue_o,
    input  logic                             issue_ready_i,

    // Compare at S1
    input  logic [kls_pkg::line_addr_width(Cfg)-1:0] cmp_line_i,
    input  logic [      kls_pkg::set_width(Cfg)-1:0] cmp_set_i,
    output logic [                 Cfg.trackers-1:0] cmp_victim_o,
    output logic [                     Cfg.ways-1:0] cmp_held_o,
    input  logic [     kls_pkg::part_width(Cfg)-1:0] cmp_part_i,
    output logic [                     Cfg.ways-1:0] cmp_stash_o,

    // Pass results
    input logic                                      report_valid_i,
    input report_t                                   report_i,
    input logic                                      s5_valid_i,
    input logic    [kls_pkg::tracker_width(Cfg)-1:0] s5_trk_i,

    // Resource levels for wake-up
    input logic rsp_avail_i,
    input logic data_avail_i,
    input logic wb_avail_evict_i,
    input logic wb_avail_other_i,
    input logic snp_avail_i,

    // Core write data
    input  logic        core_wdata_valid_i,
    input  core_wdata_t core_wdata_i,
    output logic        core_wdata_ready_o,

    // Line buffer write of pulled data
    output logic                                   lb_wdata_valid_o,
    output logic [kls_pkg::tracker_width(Cfg)-1:0] lb_wdata_trk_o,
    output logic [         kls_pkg::LineWidth-1:0] lb_wdata_o,
    output logic [      kls_pkg::BeatsPerLine-1:0] lb_wpoison_o,

    // Memory port
    input  logic                                               mem_rd_done_valid_i,
    input  logic [            kls_pkg::tracker_width(Cfg)-1:0] mem_rd_done_trk_i,
    input  logic                                               mem_rd_done_error_i,
    input  logic                                               fwd_done_valid_i,
    input  logic [            kls_pkg::tracker_width(Cfg)-1:0] fwd_done_trk_i,
    output logic                                               wb_lb_valid_o,
    output logic [    kls_pkg::clog2_min1(Cfg.wb_entries)-1:0] wb_lb_idx_o,
    output logic [            kls_pkg::tracker_width(Cfg)-1:0] wb_lb_trk_o,
    input  logic                                               wb_lb_allow_i,
    output logic                                               wb_lb_reserve_o,
    output logic                                               wb_commit_valid_o,
    output logic [    kls_pkg::clog2_min1(Cfg.wb_entries)-1:0] wb_commit_idx_o,
    output logic                                               wb_commit_write_o,
    input  logic                                               pw_done_valid_i,
    input  logic [kls_pkg::clog2_min1(Cfg.pending_writes)-1:0] pw_done_idx_i,
    input  logic                                               wb_freed_i,
    input  logic [                         Cfg.partitions-1:0] wb_bound_freed_i,

    // Snoop acks and CompAcks
    input  logic                                   acks_done_valid_i,
    input  logic [kls_pkg::tracker_width(Cfg)-1:0] acks_done_trk_i,
    input  logic                                   acks_done_data_i,
    input  logic                                   compack_valid_i,
    input  logic [kls_pkg::tracker_width(Cfg)-1:0] compack_trk_i,
    input  logic                                   compack_data_i,
    output logic [               Cfg.trackers-1:0] compack_expected_o,

    // Responses from the line buffer
    output logic                                                  pull_valid_o,
    output logic                [   kls_pkg::core_width(Cfg)-1:0] pull_core_o,
    output logic                [           Cfg.txn_id_width-1:0] pull_txn_o,
    output logic                [kls_pkg::tracker_width(Cfg)-1:0] pull_trk_o,
    input  logic                                                  pull_ready_i,
    output logic                                                  miss_valid_o,
    output kls_pkg::core_data_e                                   miss_resp_o,
    output logic                                                  miss_no_alloc_o,
    output logic                [   kls_pkg::core_width(Cfg)-1:0] miss_core_o,
    output logic                [           Cfg.txn_id_width-1:0] miss_txn_o,
    output logic                [kls_pkg::tracker_width(Cfg)-1:0] miss_trk_o,
    input  logic                                                  miss_ready_i,

    // I/O responses and write data
    output logic [Cfg.trackers-1:0]                       io_pull_open_o,
    output logic [Cfg.trackers-1:0]                       io_comp_open_o,
    output logic [Cfg.trackers-1:0]                       io_send_open_o,
    output logic [Cfg.trackers-1:0]                       io_wdata_open_o,
    output logic [Cfg.trackers-1:0][Cfg.txn_id_width-1:0] txn_o,
    input  logic [Cfg.trackers-1:0]                       io_pull_mask_i,
    input  logic [Cfg.trackers-1:0]                       io_comp_mask_i,
    input  logic [Cfg.trackers-1:0]                       io_send_mask_i,
    input  logic [Cfg.trackers-1:0]                       io_wdata_mask_i,

    // Errors
    output logic          error_valid_o,
    output kls_pkg::err_e error_o,
    output logic          ack_error_valid_o,
    output kls_pkg::err_e ack_error_o
);

  kls_tracker #(
      .Cfg          (Cfg),
      .core_wdata_t (core_wdata_t),
      .admit_port_t (admit_t),
      .issue_port_t (issue_t),
      .report_port_t(report_t)
  ) u_tracker (
      .*
  );

endmodule
