// Request trackers
`include "kls_types.svh"
`include "kls_core_types.svh"

module kls_tracker #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type core_wdata_t = logic,
    parameter type admit_port_t = logic,
    parameter type issue_port_t = logic,
    parameter type report_port_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // Ingress
    output logic                                          free_valid_o,
    output logic        [kls_pkg::tracker_width(Cfg)-1:0] free_tracker_o,
    input  logic                                          admit_valid_i,
    input  admit_port_t                                   admit_i,
    output logic                                          retire_valid_o,
    output logic        [   kls_pkg::part_width(Cfg)-1:0] retire_part_o,
    output logic        [kls_pkg::tracker_width(Cfg)-1:0] retire_trk_o,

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
    input  logic        [Cfg.partitions-1:0][3:0] weight_i,
    output logic                                  issue_valid_o,
    output issue_port_t                           issue_o,
    input  logic                                  issue_ready_i,

    // Compare at S1
    input  logic [kls_pkg::line_addr_width(Cfg)-1:0] cmp_line_i,
    input  logic [      kls_pkg::set_width(Cfg)-1:0] cmp_set_i,
    output logic [                 Cfg.trackers-1:0] cmp_victim_o,
    output logic [                     Cfg.ways-1:0] cmp_held_o,
    input  logic [     kls_pkg::part_width(Cfg)-1:0] cmp_part_i,
    output logic [                     Cfg.ways-1:0] cmp_stash_o,

    // Pass results
    input logic                                           report_valid_i,
    input report_port_t                                   report_i,
    input logic                                           s5_valid_i,
    input logic         [kls_pkg::tracker_width(Cfg)-1:0] s5_trk_i,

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

  `KLS_SLICE_TYPES(Cfg)
  `KLS_CORE_TYPES(Cfg)

  localparam int unsigned Trackers = Cfg.trackers;
  localparam int unsigned Ways = Cfg.ways;
  localparam int unsigned SetWidth = kls_pkg::set_width(Cfg);
  localparam int unsigned MaintTracker = Trackers - 1;
  localparam int unsigned TrackerSlots = 1 << kls_pkg::tracker_width(Cfg);

  typedef struct packed {
    kls_core_pkg::trk_state_e state;
    kls_pkg::req_op_e         op;
    line_addr_t               addr;
    core_t                    core;
    part_t                    part;
    part_t                    target_part;
    txn_t                     txn;
    kls_pkg::pass_e           pass;
    logic                     first;
    logic                     tail;
    trk_t                     pred;
    kls_core_pkg::sleep_e     sleep;
    pw_idx_t                  sleep_pending;
    logic                     hit;
    logic                     hold;
    way_t                     way;
    logic                     victim;
    tag_t                     victim_tag;
    logic                     victim_dirty;
    logic                     victim_wb;
    wb_idx_t                  victim_wb_idx;
    logic                     victim_filled;
    logic                     victim_ack_data;
    logic                     snoop_wait;
    logic                     snoop_victim;
    logic                     ack_data;
    logic                     mem_wait;
    logic                     fill;
    logic                     complete;
    logic                     compack;
    logic                     miss;
    kls_pkg::core_data_e      miss_resp;
    logic                     no_alloc;
    logic                     other_wb;
    wb_idx_t                  other_wb_idx;
    logic                     other_copy;
    logic                     other_commit;
    logic                     other_write;
    logic                     s5_wait;
    logic                     pull;
    logic                     wdata_wait;
    logic                     io;
    logic                     io_pull;
    logic                     io_comp;
    logic                     io_send;
    logic                     stash_fill;
    logic                     hint_valid;
    logic                     hint;
    line_state_t              line_state;
  } entry_t;

  entry_t      [Trackers-1:0] trk_q;
  entry_t      [Trackers-1:0] trk_d;
  admit_port_t                admit;
  report_t                    report;

  assign admit  = admit_i;
  assign report = report_t'(report_i);

  // State vectors
  trk_vec_t active;
  trk_vec_t isolate_match;
  trk_vec_t retired_now;
  trk_vec_t pending_q;
  trk_vec_t parked;
  trk_vec_t ready_new;
  trk_vec_t ready_other;
  trk_vec_t retire_ready;
  trk_vec_t pull_ready_vec;
  trk_vec_t miss_ready_vec;
  trk_vec_t commit_ready;
  trk_vec_t copy_ready;

  always_comb begin
    for (int unsigned index = 0; index < Trackers; index++) begin
      active[index] = trk_q[index].state != kls_core_pkg::TrkFree;
      // Offer the first pass of an I/O request with the other passes
      // A stash is ready only once its data has arrived, long after its admission, so in the age
      // order of new requests it would go ahead of every core request admitted meanwhile.
      ready_new[index] = trk_q[index].state == kls_core_pkg::TrkReady && !trk_q[index].wdata_wait &&
          trk_q[index].first && !trk_q[index].io;
      ready_other[index] = trk_q[index].state == kls_core_pkg::TrkReady && !trk_q[index].wdata_wait &&
          (!trk_q[index].first || trk_q[index].io);
      pull_ready_vec[index] = active[index] && trk_q[index].pull;
      miss_ready_vec[index] = trk_q[index].state == kls_core_pkg::TrkWait && trk_q[index].miss &&
          !trk_q[index].mem_wait && !trk_q[index].fill;
      commit_ready[index] = trk_q[index].state == kls_core_pkg::TrkWait &&
          ((trk_q[index].victim_wb && trk_q[index].victim_filled && !trk_q[index].snoop_wait) || trk_q[index].other_commit);
      copy_ready[index] = trk_q[index].state == kls_core_pkg::TrkWait && trk_q[index].other_copy;
      retire_ready[index] = trk_q[index].state == kls_core_pkg::TrkWait && !trk_q[index].mem_wait &&
          !trk_q[index].snoop_wait && !trk_q[index].fill && !trk_q[index].complete && !trk_q[index].compack &&
          !trk_q[index].miss && !trk_q[index].s5_wait && !trk_q[index].pull && !trk_q[index].wdata_wait &&
          !trk_q[index].victim_wb && !trk_q[index].other_wb && !trk_q[index].io_pull &&
          !trk_q[index].io_comp && !trk_q[index].io_send &&
          !(retire_hold_valid_i && retire_hold_trk_i == trk_t'(index));
    end
  end

  // Admissions, and tracker parts for the retirement record
  part_t    [Trackers-1:0] parts;
  trk_vec_t                admit_mask;
  trk_vec_t                retire_mask;
  logic                    retire_valid;
  trk_t                    retire_trk;

  always_comb begin
    for (int unsigned index = 0; index < Trackers; index++) begin
      parts[index] = trk_q[index].part;
    end
  end

  // Take a deletion in a cycle without an admission, so the link compare sees one new tracker
  logic       maint_admit;
  logic       admit_any;
  trk_t       admit_trk;
  line_addr_t admit_addr;

  assign maint_admit_ready_o = !admit_valid_i && !active[MaintTracker];
  assign maint_admit = maint_admit_valid_i && maint_admit_ready_o;
  assign admit_any = admit_valid_i || maint_admit;
  assign admit_trk = admit_valid_i ? admit.tracker : trk_t'(MaintTracker);
  assign admit_addr = admit_valid_i ? admit.addr : maint_admit_addr_i;
  assign admit_mask = admit_any ? (trk_vec_t'(1) << admit_trk) : '0;
  assign retire_valid_o = retire_valid;
  assign retire_trk_o = retire_trk;

  // Keep the mark of a background eviction on the maintenance tracker
  logic maint_evict_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_evict_q <= 1'b0;
    end else if (maint_admit) begin
      maint_evict_q <= maint_admit_evict_i;
    end
  end

  // Link a new request behind the youngest tracker on its line
  logic       link_q;
  trk_t       link_trk_q;
  line_addr_t link_addr_q;
  trk_vec_t   link_match;

  always_comb begin
    for (int unsigned index = 0; index < Trackers; index++) begin
      link_match[index] = link_q && trk_q[index].tail && active[index] &&
          trk_t'(index) != link_trk_q && !retire_mask[index] &&
          trk_q[index].addr == link_addr_q;
    end
  end

  logic                                 link_found;
  trk_t                                 link_index;
  logic [kls_pkg::tracker_width(Cfg):0] link_pick;

  kls_first_set #(
      .Width(Trackers)
  ) u_link_pick (
      .vector_i(link_match),
      .found_o (link_found),
      .onehot_o(),
      .index_o (link_index)
  );

  assign link_pick = {link_found, link_index};

  // Order trackers by admission, pick the oldest of each set and the next pass
  localparam int unsigned Picks = 6;

  logic     [   Picks-1:0][Trackers-1:0] pick_candidates;
  logic     [   Picks-1:0][Trackers-1:0] pick_oldest;
  logic     [Trackers-1:0][Trackers-1:0] older;
  issue_t   [Trackers-1:0]               passes;
  issue_t                                issue_pick;
  trk_vec_t                              issue_mask;

  always_comb begin
    for (int unsigned index = 0; index < Trackers; index++) begin
      passes[index] = '{
          tracker: trk_t'(index),
          pass: trk_q[index].pass,
          op: trk_q[index].op,
          addr: trk_q[index].addr,
          core: trk_q[index].core,
          part: trk_q[index].part,
          target_part: trk_q[index].target_part,
          txn: trk_q[index].txn,
          maint_op: kls_pkg::MaintDelete,
          background_evict: index == MaintTracker && maint_evict_q,
          way: trk_q[index].way,
          hit: trk_q[index].hit,
          ack_data: trk_q[index].ack_data,
          first: trk_q[index].first,
          hint: trk_q[index].hint,
          isolated: 1'b0,
          discard: 1'b0,
          scrub_poison: '0,
          line_state: trk_q[index].line_state
      };
    end
  end

  kls_tracker_order #(
      .Cfg         (Cfg),
      .Picks       (Picks),
      .issue_port_t(issue_t)
  ) u_order (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .admit_valid_i  (admit_any),
      .admit_tracker_i(admit_trk),
      .active_i       (active | parked | isolate_match),
      .free_valid_o   (free_valid_o),
      .free_tracker_o (free_tracker_o),
      .retire_ready_i (retire_ready),
      .parts_i        (parts),
      .retire_mask_o  (retire_mask),
      .retire_valid_o (retire_valid),
      .retire_trk_o   (retire_trk),
      .retire_part_o  (retire_part_o),
      .candidates_i   (pick_candidates),
      .oldest_o       (pick_oldest),
      .older_o        (older),
      .weight_i       (weight_i),
      .ready_new_i    (ready_new),
      .ready_other_i  (ready_other),
      .passes_i       (passes),
      .issue_valid_o  (issue_valid_o),
      .issue_o        (issue_pick),
      .issue_ready_i  (issue_ready_i),
      .issue_mask_o   (issue_mask)
  );

  assign issue_o = issue_port_t'(issue_pick);

  // Wake the oldest sleeper of each free resource
  function automatic trk_vec_t sleepers(entry_t [Trackers-1:0] entries, kls_core_pkg::sleep_e kind);
    trk_vec_t result;
    for (int unsigned index = 0; index < Trackers; index++) begin
      result[index] = entries[index].state == kls_core_pkg::TrkSleep &&
          entries[index].sleep == kind;
    end
    return result;
  endfunction

  trk_vec_t resource_wake;

  assign pick_candidates[0] = sleepers(trk_q, kls_core_pkg::SlpRsp);
  assign pick_candidates[1] = sleepers(trk_q, kls_core_pkg::SlpData);
  assign pick_candidates[2] = sleepers(trk_q, kls_core_pkg::SlpWbEvict);
  assign pick_candidates[3] = sleepers(trk_q, kls_core_pkg::SlpWbOther);
  assign pick_candidates[4] = sleepers(trk_q, kls_core_pkg::SlpSnoop);
  assign pick_candidates[5] = miss_ready_vec;

  always_comb begin
    resource_wake = '0;
    if (rsp_avail_i) begin
      resource_wake |= pick_oldest[0];
    end
    if (data_avail_i) begin
      resource_wake |= pick_oldest[1];
    end
    if (wb_avail_evict_i) begin
      resource_wake |= pick_oldest[2];
    end
    if (wb_avail_other_i) begin
      resource_wake |= pick_oldest[3];
    end
    if (snp_avail_i) begin
      resource_wake |= pick_oldest[4];
    end
  end

  // Send pulls and miss lines, and take pulled write data
  trk_vec_t                           pull_mask;
  trk_vec_t                           miss_mask;
  trk_vec_t                           wdata_mask;
  trk_vec_t                           wdata_open;
  trk_vec_t                           no_alloc;
  core_t               [Trackers-1:0] cores;
  txn_t                [Trackers-1:0] txns;
  kls_pkg::core_data_e [Trackers-1:0] miss_resps;

  always_comb begin
    for (int unsigned index = 0; index < Trackers; index++) begin
      wdata_open[index] = trk_q[index].wdata_wait && !trk_q[index].pull && !trk_q[index].io &&
          active[index];
      no_alloc[index] = trk_q[index].no_alloc;
      cores[index] = trk_q[index].core;
      txns[index] = trk_q[index].txn;
      miss_resps[index] = trk_q[index].miss_resp;
    end
  end

  kls_tracker_send #(
      .Cfg         (Cfg),
      .core_wdata_t(core_wdata_t)
  ) u_send (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pull_open_i       (pull_ready_vec),
      .miss_open_i       (pick_oldest[5]),
      .wdata_open_i      (wdata_open),
      .core_i            (cores),
      .txn_i             (txns),
      .miss_resp_i       (miss_resps),
      .no_alloc_i        (no_alloc),
      .pull_mask_o       (pull_mask),
      .miss_mask_o       (miss_mask),
      .wdata_mask_o      (wdata_mask),
      .pull_valid_o      (pull_valid_o),
      .pull_core_o       (pull_core_o),
      .pull_txn_o        (pull_txn_o),
      .pull_trk_o        (pull_trk_o),
      .pull_ready_i      (pull_ready_i),
      .core_wdata_valid_i(core_wdata_valid_i),
      .core_wdata_i      (core_wdata_i),
      .core_wdata_ready_o(core_wdata_ready_o),
      .lb_wdata_valid_o  (lb_wdata_valid_o),
      .lb_wdata_trk_o    (lb_wdata_trk_o),
      .lb_wdata_o        (lb_wdata_o),
      .lb_wpoison_o      (lb_wpoison_o),
      .error_valid_o     (error_valid_o),
      .error_o           (error_o),
      .miss_valid_o      (miss_valid_o),
      .miss_resp_o       (miss_resp_o),
      .miss_no_alloc_o   (miss_no_alloc_o),
      .miss_core_o       (miss_core_o),
      .miss_txn_o        (miss_txn_o),
      .miss_trk_o        (miss_trk_o),
      .miss_ready_i      (miss_ready_i)
  );

  // Commit writeback entries and copy CompAckData lines
  trk_vec_t                commit_mask;
  trk_vec_t                copy_mask;
  trk_vec_t                victim_wb;
  trk_vec_t                victim_write;
  trk_vec_t                other_write;
  wb_idx_t  [Trackers-1:0] victim_wb_idx;
  wb_idx_t  [Trackers-1:0] other_wb_idx;

  always_comb begin
    for (int unsigned index = 0; index < Trackers; index++) begin
      victim_wb[index] = trk_q[index].victim_wb;
      victim_wb_idx[index] = trk_q[index].victim_wb_idx;
      victim_write[index] = trk_q[index].victim_dirty || trk_q[index].victim_ack_data;
      other_wb_idx[index] = trk_q[index].other_wb_idx;
      other_write[index] = trk_q[index].other_write;
    end
  end

  kls_tracker_wb #(
      .Cfg(Cfg)
  ) u_wb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .commit_ready_i   (commit_ready),
      .copy_ready_i     (copy_ready),
      .victim_wb_i      (victim_wb),
      .victim_wb_idx_i  (victim_wb_idx),
      .victim_write_i   (victim_write),
      .other_wb_idx_i   (other_wb_idx),
      .other_write_i    (other_write),
      .commit_mask_o    (commit_mask),
      .copy_mask_o      (copy_mask),
      .wb_commit_valid_o(wb_commit_valid_o),
      .wb_commit_idx_o  (wb_commit_idx_o),
      .wb_commit_write_o(wb_commit_write_o),
      .wb_lb_valid_o    (wb_lb_valid_o),
      .wb_lb_idx_o      (wb_lb_idx_o),
      .wb_lb_trk_o      (wb_lb_trk_o),
      .copy_allow_i     (wb_lb_allow_i),
      .copy_reserve_o   (wb_lb_reserve_o)
  );


  // Offer I/O pulls, completions and lines, and take I/O beats
  // A line leaves only after its memory read, snoop and array read are done.
  always_comb begin
    for (int unsigned index = 0; index < Trackers; index++) begin
      io_pull_open_o[index] = active[index] && trk_q[index].io_pull;
      io_comp_open_o[index] = active[index] && trk_q[index].io_comp;
      io_send_open_o[index] = trk_q[index].state == kls_core_pkg::TrkWait && trk_q[index].io_send &&
          !trk_q[index].mem_wait && !trk_q[index].snoop_wait && !trk_q[index].s5_wait &&
          !trk_q[index].complete;
      io_wdata_open_o[index] = active[index] && trk_q[index].io && trk_q[index].wdata_wait &&
          !trk_q[index].io_pull;
      txn_o[index] = trk_q[index].txn;
    end
  end

  // Compare the S1 line with victims and held ways
  always_comb begin
    cmp_held_o  = '0;
    cmp_stash_o = '0;
    for (int unsigned index = 0; index < Trackers; index++) begin
      if (active[index] && trk_q[index].stash_fill && trk_q[index].target_part == cmp_part_i &&
          trk_q[index].addr[SetWidth-1:0] == cmp_set_i) begin
        cmp_stash_o[trk_q[index].way] = 1'b1;
      end
      cmp_victim_o[index] = active[index] && trk_q[index].victim &&
          {trk_q[index].victim_tag, trk_q[index].addr[SetWidth-1:0]} == cmp_line_i;
      if (active[index] && trk_q[index].hold && trk_q[index].addr[SetWidth-1:0] == cmp_set_i) begin
        cmp_held_o[trk_q[index].way] = 1'b1;
      end
    end
  end

  // Find the tracker that holds a way, and the line and partition it leaves there
  // A retired tracker whose isolated entry waits for its deletion still names its line, after
  // any tracker that holds the way now.
  trk_vec_t holder_active;
  trk_vec_t holder_parked;
  trk_vec_t holder_match;

  always_comb begin
    for (int unsigned index = 0; index < Trackers; index++) begin
      logic way_match;
      way_match = trk_q[index].hold && trk_q[index].addr[SetWidth-1:0] == holder_set_i &&
          trk_q[index].way == holder_way_i;
      holder_active[index] = active[index] && way_match;
      holder_parked[index] = parked[index] && way_match;
    end
  end

  assign holder_match = holder_active != '0 ? holder_active : holder_parked;

  always_comb begin
    holder_addr_o = '0;
    holder_part_o = '0;
    for (int unsigned index = 0; index < Trackers; index++) begin
      if (holder_match[index]) begin
        holder_addr_o |= trk_q[index].addr;
        holder_part_o |= trk_q[index].stash_fill ? trk_q[index].target_part : trk_q[index].part;
      end
    end
  end

  assign holder_valid_o = holder_match != '0;
  assign holders_o = holder_active;

  assign compack_expected_o = active & compack_vector(trk_q);

  // Flag a CompAck of the wrong kind
  // A no-allocate unique read expects CompAckData and every other response a plain CompAck. Either
  // kind still ends the wait, so malformed acks never hang a tracker.
  logic                    ack_error_q;
  logic [TrackerSlots-1:0] other_wb_view;

  for (genvar slot = 0; slot < TrackerSlots; slot++) begin : gen_other_wb_view
    if (slot < Trackers) begin : gen_used
      assign other_wb_view[slot] = trk_q[slot].other_wb;
    end else begin : gen_padding
      assign other_wb_view[slot] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_error_q <= 1'b0;
    end else begin
      ack_error_q <= compack_valid_i && (compack_data_i != other_wb_view[compack_trk_i]);
    end
  end

  assign ack_error_valid_o = ack_error_q;
  assign ack_error_o = kls_pkg::ErrBadAck;

  function automatic trk_vec_t compack_vector(entry_t [Trackers-1:0] entries);
    trk_vec_t result;
    for (int unsigned index = 0; index < Trackers; index++) begin
      result[index] = entries[index].compack;
    end
    return result;
  endfunction

  // Find a retiring tracker that holds the way and line of the deletion
  logic        holder_retires;
  line_state_t holder_state;
  trk_vec_t    holder_taken;

  always_comb begin
    holder_retires = 1'b0;
    holder_state   = '0;
    holder_taken   = '0;
    for (int unsigned index = 0; index < MaintTracker; index++) begin
      if (retire_mask[index] && trk_q[index].hold &&
          trk_q[index].addr == trk_q[MaintTracker].addr &&
          trk_q[index].way == trk_q[MaintTracker].way) begin
        holder_retires = 1'b1;
        holder_state = trk_q[index].line_state;
        holder_taken[index] = active[MaintTracker] && trk_q[MaintTracker].op == kls_pkg::ReqDelete &&
            trk_q[MaintTracker].pass == kls_pkg::PassLookup;
      end
    end
  end

  // Take the record of a parked or retiring holder when the deletion is admitted
  trk_vec_t    admit_taken;
  line_state_t admit_state;

  always_comb begin
    admit_taken = '0;
    admit_state = '0;
    if (maint_admit) begin
      admit_taken = holder_match & (parked | retire_mask);
      admit_taken[MaintTracker] = 1'b0;
    end
    for (int unsigned index = 0; index < MaintTracker; index++) begin
      if (admit_taken[index]) begin
        admit_state |= trk_q[index].line_state;
      end
    end
  end

  // Mark the holder of an entry isolated at S4, including one that retires in this cycle
  // A marked tracker keeps its record and its slot after it retires, until the maintenance
  // tracker takes the deletion, so the deletion always has room and a record to rebuild from.
  way_t pending_way_q[Trackers];

  assign retired_now = retire_valid ? trk_vec_t'(1) << retire_trk : '0;

  always_comb begin
    for (int unsigned index = 0; index < Trackers; index++) begin
      isolate_match[index] = isolate_valid_i && index != MaintTracker &&
          (active[index] || retired_now[index]) && trk_q[index].hold &&
          trk_q[index].addr[SetWidth-1:0] == isolate_set_i && trk_q[index].way == isolate_way_i;
      parked[index] = !active[index] &&
          (pending_q[index] || (keep_valid_i && keep_trk_i == trk_t'(index)));
    end
  end

  logic pending_found;
  trk_t pending_index;

  kls_first_set #(
      .Width(Trackers)
  ) u_pending_pick (
      .vector_i(pending_q & ~active),
      .found_o (pending_found),
      .onehot_o(),
      .index_o (pending_index)
  );

  // Pad the record to a power of two, so an index past the last tracker reads a defined value
  set_t [TrackerSlots-1:0] pending_set_view;
  way_t [TrackerSlots-1:0] pending_way_view;

  for (genvar slot = 0; slot < TrackerSlots; slot++) begin : gen_pending_view
    if (slot < Trackers) begin : gen_used
      assign pending_set_view[slot] = trk_q[slot].addr[SetWidth-1:0];
      assign pending_way_view[slot] = pending_way_q[slot];
    end else begin : gen_padding
      assign pending_set_view[slot] = '0;
      assign pending_way_view[slot] = '0;
    end
  end

  assign pending_valid_o = pending_found;
  assign pending_trk_o   = pending_index;
  assign pending_set_o   = pending_set_view[pending_index];
  assign pending_way_o   = pending_way_view[pending_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      for (int unsigned index = 0; index < Trackers; index++) begin
        pending_way_q[index] <= '0;
      end
    end else begin
      for (int unsigned index = 0; index < Trackers; index++) begin
        if (isolate_match[index]) begin
          pending_q[index]     <= 1'b1;
          pending_way_q[index] <= isolate_way_i;
        end else if (admit_taken[index] ||
                     (holder_taken[index] && pending_way_q[index] == trk_q[MaintTracker].way) ||
                     (pending_take_i && pending_index == trk_t'(index))) begin
          pending_q[index] <= 1'b0;
        end
      end
    end
  end

  // Name the way of the tracker that retires, for the pipeline's count of held ways
  logic retire_hold_q;
  set_t retire_set_q;
  way_t retire_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_hold_q <= 1'b0;
      retire_set_q  <= '0;
      retire_way_q  <= '0;
    end else begin
      retire_hold_q <= 1'b0;
      retire_set_q  <= '0;
      retire_way_q  <= '0;
      for (int unsigned index = 0; index < Trackers; index++) begin
        if (retire_mask[index]) begin
          retire_hold_q <= trk_q[index].hold;
          retire_set_q  <= trk_q[index].addr[SetWidth-1:0];
          retire_way_q  <= trk_q[index].way;
        end
      end
    end
  end

  assign retire_hold_o = retire_hold_q;
  assign retire_set_o  = retire_set_q;
  assign retire_way_o  = retire_way_q;

  // Next state of every tracker
  always_comb begin
    for (int unsigned index = 0; index < Trackers; index++) begin
      entry_t entry;
      trk_t   self;
      logic   reported;
      entry = trk_q[index];
      self = trk_t'(index);
      reported = report_valid_i && report.tracker == self;

      // Events that arrive in any state
      if (s5_valid_i && s5_trk_i == self) begin
        entry.s5_wait = 1'b0;
        entry.victim_filled = 1'b1;
      end
      if ((mem_rd_done_valid_i && mem_rd_done_trk_i == self) ||
          (fwd_done_valid_i && fwd_done_trk_i == self)) begin
        entry.mem_wait = 1'b0;
      end
      // Keep the victim's ack apart from every later snoop of the tracker, such as a StashHint
      if (acks_done_valid_i && acks_done_trk_i == self) begin
        entry.snoop_wait = 1'b0;
        if (entry.snoop_victim) begin
          entry.victim_ack_data = acks_done_data_i;
          entry.snoop_victim = 1'b0;
        end else begin
          entry.ack_data = acks_done_data_i;
        end
      end
      if (compack_valid_i && compack_trk_i == self) begin
        entry.compack = 1'b0;
        if (entry.other_wb) begin
          entry.other_copy   = compack_data_i;
          entry.other_commit = !compack_data_i;
          entry.other_write  = 1'b0;
        end
      end
      if (miss_mask[index]) begin
        entry.miss = 1'b0;
      end

      // Take the record of the holder that a deletion waits for, as the holder retires
      // A holder with no pass left leaves an uncorrectable entry unwritten, so the deletion's own
      // lookup rebuilds it from this record.
      if (index == MaintTracker && active[index] && entry.op == kls_pkg::ReqDelete &&
          entry.pass == kls_pkg::PassLookup && holder_retires) begin
        entry.hit = 1'b1;
        entry.line_state = holder_state;
      end

      if (pull_mask[index]) begin
        entry.pull = 1'b0;
      end
      if (wdata_mask[index] || io_wdata_mask_i[index]) begin
        entry.wdata_wait = 1'b0;
      end
      if (io_pull_mask_i[index]) begin
        entry.io_pull = 1'b0;
      end
      if (io_comp_mask_i[index]) begin
        entry.io_comp = 1'b0;
      end
      if (io_send_mask_i[index]) begin
        entry.io_send = 1'b0;
      end
      if (copy_mask[index]) begin
        entry.other_copy   = 1'b0;
        entry.other_commit = 1'b1;
        entry.other_write  = 1'b1;
      end
      if (commit_mask[index]) begin
        if (entry.victim_wb) begin
          entry.victim_wb = 1'b0;
        end else begin
          entry.other_wb = 1'b0;
          entry.other_commit = 1'b0;
        end
      end
      if (link_pick[kls_pkg::tracker_width(
              Cfg
          )] && link_pick[kls_pkg::tracker_width(
              Cfg
          )-1:0] == self) begin
        entry.tail = 1'b0;
      end

      // Pass scheduling
      case (entry.state)
        kls_core_pkg::TrkLink: begin
          entry.tail = 1'b1;
          if (link_pick[kls_pkg::tracker_width(Cfg)]) begin
            entry.state = kls_core_pkg::TrkChained;
            entry.pred  = link_pick[kls_pkg::tracker_width(Cfg)-1:0];
          end else begin
            entry.state = kls_core_pkg::TrkReady;
          end
        end
        kls_core_pkg::TrkChained: begin
          if (retire_valid && retire_trk == entry.pred) begin
            entry.state = kls_core_pkg::TrkReady;
          end
        end
        kls_core_pkg::TrkReady: begin
          if (issue_mask[index]) begin
            entry.state = kls_core_pkg::TrkPipe;
            entry.first = 1'b0;
          end
        end
        kls_core_pkg::TrkPipe: begin
          if (reported) begin
            case (report.outcome)
              kls_core_pkg::OutRetry: entry.state = kls_core_pkg::TrkReady;
              kls_core_pkg::OutSleep: begin
                entry.state = kls_core_pkg::TrkSleep;
                entry.sleep = report.sleep;
                entry.pred = report.sleep_tracker;
                entry.sleep_pending = report.sleep_pending;
                // Wake at once when the awaited event is in this very cycle.
                if ((report.sleep == kls_core_pkg::SlpTracker && retire_valid &&
                     retire_trk == report.sleep_tracker) ||
                    (report.sleep == kls_core_pkg::SlpPending && pw_done_valid_i &&
                     pw_done_idx_i == report.sleep_pending) ||
                    (report.sleep == kls_core_pkg::SlpWbHit && wb_freed_i) ||
                    (report.sleep == kls_core_pkg::SlpWbBound && wb_bound_freed_i[entry.part])) begin
                  entry.state = kls_core_pkg::TrkReady;
                end
              end
              default: begin
                entry.state = kls_core_pkg::TrkWait;
                case (report.pass)
                  kls_pkg::PassLookup: begin
                    entry.first = 1'b0;
                    entry.hit = report.hit;
                    entry.hold = report.hold;
                    entry.way = report.way;
                    entry.victim = report.victim;
                    entry.victim_tag = report.victim_tag;
                    entry.victim_dirty = report.victim_dirty;
                    entry.victim_wb = report.victim_wb;
                    entry.victim_wb_idx = report.victim_wb_idx;
                    entry.victim_filled = 1'b0;
                    entry.victim_ack_data = 1'b0;
                    entry.snoop_wait = report.snoop;
                    entry.snoop_victim = report.snoop_victim;
                    entry.ack_data = 1'b0;
                    entry.mem_wait = report.mem_read;
                    entry.fill = report.fill;
                    entry.complete = (report.snoop && !report.snoop_victim) || report.pull;
                    entry.pull = report.pull;
                    entry.wdata_wait = report.pull;
                    entry.compack = report.compack && !(report.snoop && !report.snoop_victim);
                    entry.miss = report.miss_send;
                    entry.miss_resp = report.miss_resp;
                    entry.no_alloc = report.no_alloc;
                    entry.other_wb = report.other_wb;
                    entry.other_wb_idx = report.other_wb_idx;
                    entry.other_copy = report.other_wb && entry.io;
                    entry.io_send = report.io_send;
                    entry.io_comp = entry.io_comp || report.io_comp;
                    entry.stash_fill = report.fill && entry.io;
                    entry.s5_wait = 1'b1;
                    entry.line_state = report.line_state;
                    if (report.fill) begin
                      entry.pass = kls_pkg::PassFill;
                    end else begin
                      entry.pass = kls_pkg::PassComplete;
                    end
                  end
                  kls_pkg::PassFill: begin
                    entry.fill = 1'b0;
                    entry.stash_fill = 1'b0;
                    entry.line_state = report.line_state;
                  end
                  default: begin
                    entry.complete = 1'b0;
                    entry.compack = report.compack;
                    entry.io_send = report.io_send;
                    entry.s5_wait = 1'b1;
                    entry.line_state = report.line_state;
                    if (entry.hint) begin
                      entry.hint = 1'b0;
                      entry.snoop_wait = report.snoop;
                    end
                  end
                endcase
                // Complete a stash, and send its StashHint from one more pass
                if (report.io_stash) begin
                  entry.io_comp = 1'b1;
                  entry.hit = 1'b1;
                  if (entry.hint_valid) begin
                    entry.hint = 1'b1;
                    entry.complete = 1'b1;
                    entry.pass = kls_pkg::PassComplete;
                  end
                end
                // Look up again once an I/O write has dropped the slice copy
                if (report.io_redo) begin
                  entry.state = kls_core_pkg::TrkReady;
                  entry.pass = kls_pkg::PassLookup;
                  entry.hit = 1'b0;
                  entry.hold = 1'b0;
                  entry.complete = 1'b0;
                end
              end
            endcase
          end
        end
        kls_core_pkg::TrkSleep: begin
          if ((entry.sleep == kls_core_pkg::SlpTracker && retire_valid && retire_trk == entry.pred) ||
              (entry.sleep == kls_core_pkg::SlpPending && pw_done_valid_i &&
               pw_done_idx_i == entry.sleep_pending) ||
              (entry.sleep == kls_core_pkg::SlpWbHit && wb_freed_i) ||
              (entry.sleep == kls_core_pkg::SlpWbBound && wb_bound_freed_i[entry.part]) ||
              resource_wake[index]) begin
            entry.state = kls_core_pkg::TrkReady;
          end
        end
        kls_core_pkg::TrkWait: begin
          // Keep the line, way and record of a retired tracker for an isolated entry's deletion
          if (retire_mask[index]) begin
            entry = '0;
            entry.addr = trk_q[index].addr;
            entry.part = trk_q[index].stash_fill ? trk_q[index].target_part : trk_q[index].part;
            entry.hold = trk_q[index].hold;
            entry.way = trk_q[index].way;
            entry.line_state = trk_q[index].line_state;
          end else if ((entry.fill && !entry.mem_wait && !entry.snoop_wait) ||
                       (entry.complete && !entry.snoop_wait && !entry.wdata_wait)) begin
            entry.state = kls_core_pkg::TrkReady;
          end
        end
        // Drop a retired tracker's record one cycle later, unless an isolated entry needs it
        kls_core_pkg::TrkFree: begin
          if (!pending_q[index] && !isolate_match[index] &&
              !(keep_valid_i && keep_trk_i == trk_t'(index))) begin
            entry = '0;
          end
        end
        default: begin
        end
      endcase

      // Take a new request
      if (admit_mask[index]) begin
        entry = '0;
        entry.state = kls_core_pkg::TrkLink;
        entry.op = admit.op;
        entry.addr = admit.addr;
        entry.core = admit.core;
        entry.part = admit.part;
        entry.target_part = admit.target_part;
        entry.txn = admit.txn_id;
        entry.pass = kls_pkg::PassLookup;
        entry.first = 1'b1;
        // Pull the data of an I/O write at once, because its sender holds no copy of the line
        entry.io = admit.op == kls_pkg::ReqIoWrite || admit.op == kls_pkg::ReqIoRead;
        entry.io_pull = admit.op == kls_pkg::ReqIoWrite;
        entry.wdata_wait = admit.op == kls_pkg::ReqIoWrite;
        if (admit.op == kls_pkg::ReqIoWrite) begin
          entry.core = admit.target_core;
          entry.hint_valid = admit.target_core_valid;
        end
        if (!admit_valid_i) begin
          entry       = '0;
          entry.state = kls_core_pkg::TrkLink;
          entry.pass  = kls_pkg::PassLookup;
          entry.first = 1'b1;
          entry.op    = kls_pkg::ReqDelete;
          entry.addr  = maint_admit_addr_i;
          entry.part  = maint_admit_part_i;
          entry.way   = maint_admit_way_i;
          if (admit_taken != '0) begin
            entry.hit        = 1'b1;
            entry.line_state = admit_state;
          end
        end
      end

      trk_d[index] = entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // Clear one tracker at a time, because a single fill of the array is wider than lint allows
      for (int unsigned index = 0; index < Trackers; index++) begin
        trk_q[index] <= '0;
      end
      link_q      <= 1'b0;
      link_trk_q  <= '0;
      link_addr_q <= '0;
    end else begin
      trk_q       <= trk_d;
      link_q      <= admit_any;
      link_trk_q  <= admit_trk;
      link_addr_q <= admit_addr;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{mem_rd_done_error_i, admit.pool_credit, Ways};

`ifndef SYNTHESIS
  // Unique pass and tail per line
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned first = 0; first < Trackers; first++) begin
        for (int unsigned second = first + 1; second < Trackers; second++) begin
          if (active[first] && active[second] && trk_q[first].tail && trk_q[second].tail) begin
            assert (trk_q[first].addr != trk_q[second].addr)
            else
              $error(
                  "kls_tracker: trackers %0d and %0d both hold the tail of line %h",
                  first,
                  second,
                  trk_q[first].addr
              );
          end
          if (active[first] && active[second] && trk_q[first].victim && trk_q[second].victim &&
              trk_q[first].addr[SetWidth-1:0] == trk_q[second].addr[SetWidth-1:0]) begin
            assert (trk_q[first].victim_tag != trk_q[second].victim_tag)
            else $error("kls_tracker: trackers %0d and %0d evict one line", first, second);
          end
          if (active[first] && active[second] && trk_q[first].hold && trk_q[second].hold &&
              trk_q[first].addr[SetWidth-1:0] == trk_q[second].addr[SetWidth-1:0]) begin
            assert (trk_q[first].way != trk_q[second].way)
            else $error("kls_tracker: trackers %0d and %0d hold one way", first, second);
          end
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit_valid_i |-> !active[admit.tracker] && 32'(admit.tracker) != MaintTracker)
  else $error("kls_tracker: admission to busy tracker %0d", admit.tracker);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit_valid_i |-> admit.op inside {kls_pkg::ReqReadShared, kls_pkg::ReqReadUnique,
                                         kls_pkg::ReqCleanUnique, kls_pkg::ReqWriteBack,
                                         kls_pkg::ReqEvict, kls_pkg::ReqIoWrite,
                                         kls_pkg::ReqIoRead})
  else $error("kls_tracker: request kind %0d is not served", admit.op);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      report_valid_i |-> trk_q[report.tracker].state == kls_core_pkg::TrkPipe)
  else $error("kls_tracker: report for tracker %0d not in the pipeline", report.tracker);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_rd_done_valid_i |-> trk_q[mem_rd_done_trk_i].mem_wait)
  else $error("kls_tracker: memory data for tracker %0d not waiting", mem_rd_done_trk_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fwd_done_valid_i |-> trk_q[fwd_done_trk_i].mem_wait &&
      !(mem_rd_done_valid_i && mem_rd_done_trk_i == fwd_done_trk_i))
  else $error("kls_tracker: forwarded line for tracker %0d not waiting", fwd_done_trk_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acks_done_valid_i |-> trk_q[acks_done_trk_i].snoop_wait)
  else $error("kls_tracker: acks for tracker %0d without a snoop", acks_done_trk_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      compack_valid_i |-> trk_q[compack_trk_i].compack)
  else $error("kls_tracker: CompAck for tracker %0d not expected", compack_trk_i);

  // Check waits on other trackers
  function automatic logic waits_on_tracker(kls_core_pkg::trk_state_e state,
                                            kls_core_pkg::sleep_e sleep);
    return state == kls_core_pkg::TrkChained ||
        (state == kls_core_pkg::TrkSleep && sleep == kls_core_pkg::SlpTracker);
  endfunction

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned index = 0; index < Trackers; index++) begin
        trk_t pred;
        pred = trk_q[index].pred;
        if (waits_on_tracker(trk_q[index].state, trk_q[index].sleep)) begin
          assert (32'(pred) < Trackers && trk_t'(index) != pred)
          else $error("kls_tracker: tracker %0d waits on tracker %0d", index, pred);
          assert (active[pred] || (retire_valid && retire_trk == pred))
          else $error("kls_tracker: tracker %0d waits on free tracker %0d", index, pred);
          assert (!(waits_on_tracker(
              trk_q[pred].state, trk_q[pred].sleep
          ) && trk_q[pred].pred == trk_t'(index)))
          else $error("kls_tracker: trackers %0d and %0d wait on each other", index, pred);
        end
        if (trk_q[index].state == kls_core_pkg::TrkChained && active[pred]) begin
          assert (older[pred][index] && trk_q[pred].addr == trk_q[index].addr)
          else
            $error(
                "kls_tracker: tracker %0d linked behind younger or other-line tracker %0d",
                index,
                pred
            );
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(retire_mask))
  else $error("kls_tracker: more than one retirement");

  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_o |-> !active[free_tracker_o])
  else $error("kls_tracker: offered tracker %0d is busy", free_tracker_o);
`endif

endmodule
