// S3 hazard and resource check
`include "kls_types.svh"

module kls_tag_hazard #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall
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

  `KLS_SLICE_TYPES(Cfg)

  logic hazard_tracker;
  logic hazard_pending;

  // Find the tracker that evicts the line
  always_comb begin
    hazard_tracker = 1'b0;
    owner_o = '0;
    for (int unsigned index = 0; index < Cfg.trackers; index++) begin
      if (victim_match_i[index]) begin
        hazard_tracker = 1'b1;
        owner_o = trk_t'(index);
      end
    end
    if (later_victim_i) begin
      hazard_tracker = 1'b1;
      owner_o = later_owner_i;
    end
    if (ahead_victim_i && ahead_victim_addr_i == line_i) begin
      hazard_tracker = 1'b1;
      owner_o = ahead_tracker_i;
    end
  end

  // Find the pending write of the line
  always_comb begin
    pending_idx_o = '0;
    for (int unsigned index = 0; index < Cfg.pending_writes; index++) begin
      if (pending_i[index]) begin
        pending_idx_o = pw_idx_t'(index);
      end
    end
  end

  assign hazard_pending = pending_i != '0;

  // Commit, sleep, or try again
  always_comb begin
    outcome_o = kls_core_pkg::OutCommit;
    sleep_o   = kls_core_pkg::SlpNone;
    if (lookup_i && hazard_tracker) begin
      outcome_o = kls_core_pkg::OutSleep;
      sleep_o   = kls_core_pkg::SlpTracker;
    end else if (lookup_i && !hit_i && hazard_pending && !forward_i) begin
      // Only a miss that reads memory waits for the pending write. A hit needs no memory, and a
      // read that finds its line in a writeback entry takes the data from there. Later writes of
      // the line are issued only after the pending one.
      outcome_o = kls_core_pkg::OutSleep;
      sleep_o   = kls_core_pkg::SlpPending;
    end else if (lookup_i && wb_hit_i && !forward_i && wb_freed_i) begin
      // An entry freed since S1 may have been this line's, and its wake-up is gone.
      outcome_o = kls_core_pkg::OutRetry;
    end else if (lookup_i && wb_hit_i && !forward_i) begin
      outcome_o = kls_core_pkg::OutSleep;
      sleep_o   = kls_core_pkg::SlpWbHit;
    end else if (!fill_i && data_rsp_i && !data_avail_i) begin
      outcome_o = kls_core_pkg::OutSleep;
      sleep_o   = kls_core_pkg::SlpData;
    end else if (!fill_i && comp_rsp_i && !rsp_avail_i) begin
      outcome_o = kls_core_pkg::OutSleep;
      sleep_o   = kls_core_pkg::SlpRsp;
    end else if (need_snoop_i && !snp_avail_i) begin
      outcome_o = kls_core_pkg::OutSleep;
      sleep_o   = kls_core_pkg::SlpSnoop;
    end else if (need_wb_evict_i && !wb_avail_evict_i) begin
      outcome_o = kls_core_pkg::OutSleep;
      sleep_o   = kls_core_pkg::SlpWbEvict;
    end else if (need_wb_other_i && !wb_avail_other_i) begin
      outcome_o = kls_core_pkg::OutSleep;
      sleep_o   = kls_core_pkg::SlpWbOther;
    end
  end

`ifndef SYNTHESIS
  // Check only settled passes
  // The tag rows are not reset, so their contents mean nothing before the sweep has written them.
  logic checked;
  logic ahead_match;
  assign checked = valid_i && init_done_i;
  assign ahead_match = ahead_victim_i && ahead_victim_addr_i == line_i;

  assert property (@(posedge clk_i) disable iff (!rst_ni) checked |-> $onehot0(victim_match_i))
  else $error("kls_tag_hazard: line %h is the victim of trackers %b", line_i, victim_match_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      checked && later_victim_i && victim_match_i != '0 |-> victim_match_i[later_owner_i])
  else $error("kls_tag_hazard: line %h is the victim of two trackers", line_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      checked && ahead_match && victim_match_i != '0 |-> victim_match_i[ahead_tracker_i])
  else $error("kls_tag_hazard: line %h is the victim of two trackers", line_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) checked |-> $onehot0(pending_i))
  else $error("kls_tag_hazard: line %h has pending writes %b", line_i, pending_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) checked |-> !(lookup_i && fill_i))
  else $error("kls_tag_hazard: pass is both a lookup and a fill");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      checked |-> (outcome_o == kls_core_pkg::OutSleep) == (sleep_o != kls_core_pkg::SlpNone))
  else $error("kls_tag_hazard: sleep reason %0d with outcome %0d", sleep_o, outcome_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      checked && hit_i |-> sleep_o != kls_core_pkg::SlpPending)
  else $error("kls_tag_hazard: a hit sleeps on a pending write");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      checked && outcome_o == kls_core_pkg::OutRetry |-> lookup_i)
  else $error("kls_tag_hazard: retry of a pass that is no lookup");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      checked && fill_i |-> sleep_o != kls_core_pkg::SlpData && sleep_o != kls_core_pkg::SlpRsp)
  else $error("kls_tag_hazard: a fill sleeps for a response slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      checked && pending_i != '0 |-> pending_i[pending_idx_o])
  else $error("kls_tag_hazard: pending write %0d picked without a match", pending_idx_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      checked && !later_victim_i && !ahead_match && victim_match_i != '0 |->
      victim_match_i[owner_o])
  else $error("kls_tag_hazard: tracker %0d picked without a victim match", owner_o);
`endif

endmodule
