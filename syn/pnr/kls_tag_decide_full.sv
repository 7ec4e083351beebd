// Tag decision, full build
`include "kls_types.svh"
`include "kls_core_types.svh"
`include "kls_tag_types.svh"

// Stage types of the full build, which the tag pipeline declares inside its body
package kls_tag_decide_full_pkg;
  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgFull;
  `KLS_SLICE_TYPES(Cfg)
  `KLS_CORE_TYPES(Cfg)
  `KLS_TAG_STAGE_TYPES(Cfg)
endpackage

module kls_tag_decide_full
  import kls_llc_full_pkg::part_cfg_t;
  import kls_tag_decide_full_pkg::s3_t;
  import kls_tag_decide_full_pkg::s4_t;
#(
    localparam kls_pkg::kls_cfg_t Cfg = kls_tag_decide_full_pkg::Cfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Configuration
    input part_cfg_t part_cfg_i[Cfg.partitions],
    output logic [Cfg.partitions-1:0][15:0] occupancy_o,

    // Operation in S3, the one in S4, and the row S3 works on
    input  s3_t                                 s3_i,
    input  logic [kls_pkg::part_width(Cfg)-1:0] next_part_i,
    input  s4_t                                 s4_i,
    output s4_t                                 s4_o,

    // Changes since S2
    input logic [         Cfg.trackers-1:0] retire_mask_i,
    input logic [         Cfg.trackers-1:0] holders_i,
    input logic [   Cfg.pending_writes-1:0] pw_done_mask_i,
    input logic                             wb_freed_i,
    input logic [kls_pkg::BeatsPerLine-1:0] lb_pipe_poison_i,

    // Tracker that retires in this cycle, and the pass that isolates an uncorrectable entry
    input  logic                               retire_hold_i,
    input  logic [kls_pkg::set_width(Cfg)-1:0] retire_set_i,
    input  logic [kls_pkg::way_width(Cfg)-1:0] retire_way_i,
    output logic                               isolate_retry_o,

    // Resources
    input  logic                                           data_avail_i,
    input  logic                                           rsp_avail_i,
    input  logic                                           snp_avail_i,
    input  logic                                           wb_avail_evict_i,
    input  logic                                           wb_avail_other_i,
    input  logic                                           line_avail_i,
    output logic                                           data_reserve_o,
    output logic                                           rsp_reserve_o,
    output logic                                           wb_alloc_valid_o,
    output logic                                           wb_alloc_evict_o,
    output logic [      kls_pkg::line_addr_width(Cfg)-1:0] wb_alloc_addr_o,
    input  logic [kls_pkg::clog2_min1(Cfg.wb_entries)-1:0] wb_alloc_idx_i,
    input  logic [                     Cfg.partitions-1:0] bound_full_i,
    output logic                                           bound_take_o,

    // Sharer pool
    input  logic [                     Cfg.cores-1:0] pool_vector_i,
    input  logic                                      pool_fixed_i,
    input  logic                                      pool_bad_i,
    input  logic                                      take_valid_i,
    input  logic [kls_pkg::pool_index_width(Cfg)-1:0] take_index_i,
    output logic                                      take_o,
    input  logic                                      snoop_busy_i
);

  kls_tag_decide #(
      .Cfg       (Cfg),
      .part_cfg_t(part_cfg_t),
      .s3_port_t (s3_t),
      .s4_port_t (s4_t)
  ) u_tag_decide (
      .*
  );

endmodule
