// Memory port, full build
`include "kls_types.svh"

module kls_mem_port_full
  import kls_llc_full_pkg::*;
#(
    localparam kls_pkg::kls_cfg_t Cfg = kls_llc_full_pkg::Cfg,
    localparam int unsigned TrackerWidth = kls_pkg::tracker_width(Cfg),
    localparam int unsigned LineAddrWidth = kls_pkg::line_addr_width(Cfg),
    localparam int unsigned EntryWidth = kls_pkg::clog2_min1(Cfg.wb_entries),
    localparam int unsigned PendingWidth = kls_pkg::clog2_min1(Cfg.pending_writes),
    localparam int unsigned BeatIndexWidth = $clog2(kls_pkg::BeatsPerLine)
) (
    input logic clk_i,
    input logic rst_ni,

    // Memory reads of the pipe
    input  logic                     mem_rd_valid_i,
    input  logic [ TrackerWidth-1:0] mem_rd_trk_i,
    input  logic [LineAddrWidth-1:0] mem_rd_addr_i,
    input  logic                     mem_rd_fwd_i,
    output logic                     mem_rd_done_valid_o,
    output logic [ TrackerWidth-1:0] mem_rd_done_trk_o,
    output logic                     mem_rd_done_error_o,

    // Read beats into the line buffers
    output logic                          rbeat_valid_o,
    output logic [      TrackerWidth-1:0] rbeat_trk_o,
    output logic [    BeatIndexWidth-1:0] rbeat_index_o,
    output logic [kls_pkg::BeatWidth-1:0] rbeat_data_o,
    output logic                          rbeat_poison_o,

    // Lines forwarded from writeback entries
    output logic                             fwd_valid_o,
    output logic [         TrackerWidth-1:0] fwd_trk_o,
    output logic [   kls_pkg::LineWidth-1:0] fwd_data_o,
    output logic [kls_pkg::BeatsPerLine-1:0] fwd_poison_o,
    output logic                             fwd_done_valid_o,
    output logic [         TrackerWidth-1:0] fwd_done_trk_o,

    // Writeback reservation
    output logic                     wb_avail_evict_o,
    output logic                     wb_avail_other_o,
    input  logic                     wb_alloc_valid_i,
    input  logic                     wb_alloc_evict_i,
    input  logic [LineAddrWidth-1:0] wb_alloc_addr_i,
    output logic [   EntryWidth-1:0] wb_alloc_idx_o,

    // Lines written into the entries' buffer slots
    input  logic                      wb_fill_valid_i,
    input  logic [    EntryWidth-1:0] wb_fill_idx_i,
    input  logic                      wb_lb_valid_i,
    input  logic [    EntryWidth-1:0] wb_lb_idx_i,
    input  logic                      wb_ack_valid_i,
    input  logic [    EntryWidth-1:0] wb_ack_idx_i,
    output logic [Cfg.wb_entries-1:0] wb_ack_seen_o,

    // Writeback commit
    input  logic                  wb_commit_valid_i,
    input  logic [EntryWidth-1:0] wb_commit_idx_i,
    input  logic                  wb_commit_write_i,
    output logic                  wb_freed_o,

    // Free writeback entries
    output logic [Cfg.wb_entries-1:0] wb_free_o,

    // Address compare at S1 and forwarding
    input  logic [        LineAddrWidth-1:0] cmp_addr_i,
    output logic                             cmp_wb_hit_o,
    output logic [           EntryWidth-1:0] cmp_wb_idx_o,
    output logic [   Cfg.pending_writes-1:0] cmp_pw_vec_o,
    input  logic [   kls_pkg::LineWidth-1:0] fwd_line_i,
    input  logic [kls_pkg::BeatsPerLine-1:0] fwd_line_poison_i,
    output logic                             pw_done_valid_o,
    output logic [         PendingWidth-1:0] pw_done_idx_o,

    // Entry lines read from the data buffer for AXI W
    output logic                          w_rd_valid_o,
    output logic [        EntryWidth-1:0] w_rd_idx_o,
    input  logic                          w_rd_ready_i,
    input  logic                          w_beat_valid_i,
    input  logic [kls_pkg::BeatWidth-1:0] w_beat_data_i,
    input  logic                          w_beat_poison_i,
    input  logic                          w_beat_last_i,
    output logic                          w_beat_ready_o,

    // AXI4 master
    output logic    axi_aw_valid_o,
    output axi_aw_t axi_aw_o,
    input  logic    axi_aw_ready_i,
    output logic    axi_w_valid_o,
    output axi_w_t  axi_w_o,
    input  logic    axi_w_ready_i,
    input  logic    axi_b_valid_i,
    input  axi_b_t  axi_b_i,
    output logic    axi_b_ready_o,
    output logic    axi_ar_valid_o,
    output axi_ar_t axi_ar_o,
    input  logic    axi_ar_ready_i,
    input  logic    axi_r_valid_i,
    input  axi_r_t  axi_r_i,
    output logic    axi_r_ready_o,

    // Errors
    output logic          error_valid_o,
    output kls_pkg::err_e error_o
);

  kls_mem_port #(
      .Cfg     (Cfg),
      .axi_aw_t(axi_aw_t),
      .axi_w_t (axi_w_t),
      .axi_b_t (axi_b_t),
      .axi_ar_t(axi_ar_t),
      .axi_r_t (axi_r_t)
  ) u_mem_port (
      .*
  );

endmodule
