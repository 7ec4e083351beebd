// Writeback entry commits of the trackers
`include "kls_types.svh"

module kls_tracker_wb #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    localparam int unsigned TrackerWidth = kls_pkg::tracker_width(Cfg),
    localparam int unsigned EntryWidth = kls_pkg::clog2_min1(Cfg.wb_entries)
) (
    input logic clk_i,
    input logic rst_ni,

    // Trackers ready to commit or copy, and their entries
    input logic [Cfg.trackers-1:0]                 commit_ready_i,
    input logic [Cfg.trackers-1:0]                 copy_ready_i,
    input logic [Cfg.trackers-1:0]                 victim_wb_i,
    input logic [Cfg.trackers-1:0][EntryWidth-1:0] victim_wb_idx_i,
    input logic [Cfg.trackers-1:0]                 victim_write_i,
    input logic [Cfg.trackers-1:0][EntryWidth-1:0] other_wb_idx_i,
    input logic [Cfg.trackers-1:0]                 other_write_i,

    // Trackers served this cycle
    output logic [Cfg.trackers-1:0] commit_mask_o,
    output logic [Cfg.trackers-1:0] copy_mask_o,

    // Writeback buffer
    output logic                    wb_commit_valid_o,
    output logic [  EntryWidth-1:0] wb_commit_idx_o,
    output logic                    wb_commit_write_o,
    output logic                    wb_lb_valid_o,
    output logic [  EntryWidth-1:0] wb_lb_idx_o,
    output logic [TrackerWidth-1:0] wb_lb_trk_o,

    // Line queue room for a copy, and its reservation
    input  logic copy_allow_i,
    output logic copy_reserve_o
);

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Trackers = Cfg.trackers;
  localparam int unsigned TrackerSlots = 1 << TrackerWidth;

  // Pad the entry fields to a power of two, so an index past the last tracker reads a defined
  // value in every tool
  logic [TrackerSlots-1:0] victim_wb_view;
  wb_idx_t [TrackerSlots-1:0] victim_wb_idx_view;
  logic [TrackerSlots-1:0] victim_write_view;
  wb_idx_t [TrackerSlots-1:0] other_wb_idx_view;
  logic [TrackerSlots-1:0] other_write_view;

  for (genvar slot = 0; slot < TrackerSlots; slot++) begin : gen_view
    if (slot < Trackers) begin : gen_used
      assign victim_wb_view[slot] = victim_wb_i[slot];
      assign victim_wb_idx_view[slot] = victim_wb_idx_i[slot];
      assign victim_write_view[slot] = victim_write_i[slot];
      assign other_wb_idx_view[slot] = other_wb_idx_i[slot];
      assign other_write_view[slot] = other_write_i[slot];
    end else begin : gen_padding
      assign victim_wb_view[slot] = 1'b0;
      assign victim_wb_idx_view[slot] = '0;
      assign victim_write_view[slot] = 1'b0;
      assign other_wb_idx_view[slot] = '0;
      assign other_write_view[slot] = 1'b0;
    end
  end

  // Commit writeback entries and copy CompAckData lines
  logic    commit_valid_q;
  wb_idx_t commit_idx_q;
  logic    commit_write_q;
  logic    commit_found;
  trk_t    commit_trk;
  logic    copy_valid_q;
  wb_idx_t copy_idx_q;
  trk_t    copy_trk_q;
  logic    copy_found;
  trk_t    copy_trk;

  kls_first_set #(
      .Width(Trackers)
  ) u_commit_pick (
      .vector_i(commit_ready_i),
      .found_o (commit_found),
      .onehot_o(commit_mask_o),
      .index_o (commit_trk)
  );

  kls_first_set #(
      .Width(Trackers)
  ) u_copy_pick (
      .vector_i(copy_ready_i & {Trackers{copy_allow_i}}),
      .found_o (copy_found),
      .onehot_o(copy_mask_o),
      .index_o (copy_trk)
  );

  assign copy_reserve_o = copy_found;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
      commit_idx_q   <= '0;
      commit_write_q <= 1'b0;
      copy_valid_q   <= 1'b0;
      copy_idx_q     <= '0;
      copy_trk_q     <= '0;
    end else begin
      commit_valid_q <= commit_found;
      if (victim_wb_view[commit_trk]) begin
        commit_idx_q   <= victim_wb_idx_view[commit_trk];
        commit_write_q <= victim_write_view[commit_trk];
      end else begin
        commit_idx_q   <= other_wb_idx_view[commit_trk];
        commit_write_q <= other_write_view[commit_trk];
      end
      copy_valid_q <= copy_found;
      copy_idx_q   <= other_wb_idx_view[copy_trk];
      copy_trk_q   <= copy_trk;
    end
  end

  assign wb_commit_valid_o = commit_valid_q;
  assign wb_commit_idx_o = commit_idx_q;
  assign wb_commit_write_o = commit_write_q;
  assign wb_lb_valid_o = copy_valid_q;
  assign wb_lb_idx_o = copy_idx_q;
  assign wb_lb_trk_o = copy_trk_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      commit_mask_o
  ) && $onehot0(
      copy_mask_o
  ))
  else $error("kls_tracker_wb: more than one commit or copy in a cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (commit_mask_o & copy_mask_o) == '0)
  else $error("kls_tracker_wb: one tracker commits and copies in one cycle");
`endif

endmodule
