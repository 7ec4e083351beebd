// Tag pipeline
`include "kls_types.svh"
`include "kls_core_types.svh"
`include "kls_tag_types.svh"

module kls_tag_pipe #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type part_cfg_t = logic,
    parameter type issue_port_t = logic,
    parameter type report_port_t = logic,
    parameter type event_t = logic,
    parameter type entry_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input part_cfg_t part_cfg_i[Cfg.partitions],
    output logic [Cfg.partitions-1:0][15:0] occupancy_o,

    // Initialization sweep
    input  logic                               init_valid_i,
    input  logic [kls_pkg::set_width(Cfg)-1:0] init_set_i,
    output logic                               init_ready_o,
    input  logic                               init_done_i,

    // Map passes of maintenance commands, and their view of the entry at S4
    input  logic                       maint_valid_i,
    input  issue_port_t                maint_pass_i,
    output logic                       maint_ready_o,
    output logic                       maint_rd_valid_o,
    output entry_t                     maint_entry_o,
    output logic                       maint_fatal_o,
    output logic        [Cfg.ways-1:0] maint_map_o,
    output logic                       maint_map_fatal_o,
    output logic                       maint_held_o,
    output logic                       maint_deleted_o,
    output logic                       maint_retry_o,

    // Holder of an entry that a pass isolated, and the tracker that retires
    output logic                               isolate_valid_o,
    output logic [kls_pkg::set_width(Cfg)-1:0] isolate_set_o,
    output logic [kls_pkg::way_width(Cfg)-1:0] isolate_way_o,
    input  logic                               retire_hold_i,
    input  logic [kls_pkg::set_width(Cfg)-1:0] retire_set_i,
    input  logic [kls_pkg::way_width(Cfg)-1:0] retire_way_i,

    // Background eviction asked for by a miss at its partition's maximum
    output logic                               evict_valid_o,
    output logic [kls_pkg::set_width(Cfg)-1:0] evict_set_o,
    output logic [               Cfg.ways-1:0] evict_ways_o,

    // Tracker whose read waits for its scrub write
    output logic                                   scrub_hold_valid_o,
    output logic [kls_pkg::tracker_width(Cfg)-1:0] scrub_hold_trk_o,

    // Passes from the trackers
    input  logic        issue_valid_i,
    input  issue_port_t issue_i,
    output logic        issue_ready_o,

    // Tracker compare at S1
    output logic [kls_pkg::line_addr_width(Cfg)-1:0] trk_cmp_line_o,
    output logic [      kls_pkg::set_width(Cfg)-1:0] trk_cmp_set_o,
    input  logic [                 Cfg.trackers-1:0] trk_cmp_victim_i,
    input  logic [                     Cfg.ways-1:0] trk_cmp_held_i,
    input  logic [                 Cfg.trackers-1:0] trk_holders_i,
    input  logic                                     trk_kept_i,
    output logic [     kls_pkg::part_width(Cfg)-1:0] trk_cmp_part_o,
    input  logic [                     Cfg.ways-1:0] trk_cmp_stash_i,
    input  logic                                     retire_valid_i,
    input  logic [  kls_pkg::tracker_width(Cfg)-1:0] retire_trk_i,

    // Pass results to the trackers
    output logic                                           report_valid_o,
    output report_port_t                                   report_o,
    output logic                                           s5_valid_o,
    output logic         [kls_pkg::tracker_width(Cfg)-1:0] s5_trk_o,

    // Data array
    output logic                                                       da_req_o,
    output logic                                                       da_we_o,
    output logic [kls_pkg::set_width(Cfg)+kls_pkg::way_width(Cfg)-1:0] da_row_o,
    output logic [                             kls_pkg::LineWidth-1:0] da_wdata_o,
    input  logic [                             kls_pkg::LineWidth-1:0] da_rdata_i,
    input  logic                                                       da_corrected_i,
    input  logic [                          kls_pkg::BeatsPerLine-1:0] da_uncorrectable_i,

    // Line buffer read port, and array lines for I/O reads
    output logic [kls_pkg::tracker_width(Cfg)-1:0] lb_pipe_trk_o,
    input  logic [         kls_pkg::LineWidth-1:0] lb_pipe_data_i,
    input  logic [      kls_pkg::BeatsPerLine-1:0] lb_pipe_poison_i,
    output logic                                   lb_io_valid_o,
    output logic [kls_pkg::tracker_width(Cfg)-1:0] lb_io_trk_o,
    output logic [         kls_pkg::LineWidth-1:0] lb_io_data_o,
    output logic [      kls_pkg::BeatsPerLine-1:0] lb_io_poison_o,

    // Memory port
    output logic                                               mem_rd_valid_o,
    output logic [            kls_pkg::tracker_width(Cfg)-1:0] mem_rd_trk_o,
    output logic [          kls_pkg::line_addr_width(Cfg)-1:0] mem_rd_addr_o,
    output logic                                               mem_rd_fwd_o,
    input  logic                                               wb_avail_evict_i,
    input  logic                                               wb_avail_other_i,
    output logic                                               wb_alloc_valid_o,
    output logic                                               wb_alloc_evict_o,
    output logic [          kls_pkg::line_addr_width(Cfg)-1:0] wb_alloc_addr_o,
    input  logic [    kls_pkg::clog2_min1(Cfg.wb_entries)-1:0] wb_alloc_idx_i,
    output logic                                               wb_fill_valid_o,
    output logic [    kls_pkg::clog2_min1(Cfg.wb_entries)-1:0] wb_fill_idx_o,
    output logic [                     kls_pkg::LineWidth-1:0] wb_fill_data_o,
    output logic [                  kls_pkg::BeatsPerLine-1:0] wb_fill_poison_o,
    output logic [          kls_pkg::line_addr_width(Cfg)-1:0] cmp_addr_o,
    input  logic                                               cmp_wb_hit_i,
    input  logic [    kls_pkg::clog2_min1(Cfg.wb_entries)-1:0] cmp_wb_idx_i,
    input  logic [                     Cfg.pending_writes-1:0] cmp_pw_vec_i,
    output logic                                               buf_rd_valid_o,
    output logic [    kls_pkg::clog2_min1(Cfg.wb_entries)-1:0] buf_rd_idx_o,
    input  logic [                         Cfg.wb_entries-1:0] buf_busy_i,
    input  logic [                     kls_pkg::LineWidth-1:0] buf_rd_data_i,
    input  logic [                  kls_pkg::BeatsPerLine-1:0] buf_rd_poison_i,
    output logic                                               buf_rd_used_o,
    output logic [                     kls_pkg::LineWidth-1:0] fwd_line_o,
    output logic [                  kls_pkg::BeatsPerLine-1:0] fwd_line_poison_o,
    input  logic                                               line_avail_i,
    output logic                                               line_reserve_o,
    input  logic                                               pw_done_valid_i,
    input  logic [kls_pkg::clog2_min1(Cfg.pending_writes)-1:0] pw_done_idx_i,
    input  logic                                               wb_freed_i,
    input  logic [                         Cfg.wb_entries-1:0] wb_free_i,
    output logic [                         Cfg.partitions-1:0] wb_bound_freed_o,

    // Snoops
    input  logic                                                       snp_avail_i,
    output logic                                                       snp_send_valid_o,
    output kls_pkg::snp_op_e                                           snp_send_op_o,
    output logic             [      kls_pkg::line_addr_width(Cfg)-1:0] snp_send_addr_o,
    output logic             [                          Cfg.cores-1:0] snp_send_targets_o,
    output logic                                                       snp_send_owner_o,
    output logic             [        kls_pkg::tracker_width(Cfg)-1:0] snp_send_trk_o,
    output logic                                                       snp_send_to_wb_o,
    output logic             [kls_pkg::clog2_min1(Cfg.wb_entries)-1:0] snp_send_wb_idx_o,

    // Responses
    input  logic                                                  data_avail_i,
    input  logic                                                  rsp_avail_i,
    output logic                                                  data_reserve_o,
    output logic                                                  rsp_reserve_o,
    output logic                                                  hit_valid_o,
    output kls_pkg::core_data_e                                   hit_resp_o,
    output logic                                                  hit_no_alloc_o,
    output logic                [   kls_pkg::core_width(Cfg)-1:0] hit_core_o,
    output logic                [           Cfg.txn_id_width-1:0] hit_txn_o,
    output logic                [kls_pkg::tracker_width(Cfg)-1:0] hit_trk_o,
    output logic                [         kls_pkg::LineWidth-1:0] hit_data_o,
    output logic                [      kls_pkg::BeatsPerLine-1:0] hit_poison_o,
    output logic                                                  rsp_valid_o,
    output kls_pkg::core_rsp_e                                    rsp_type_o,
    output logic                [   kls_pkg::core_width(Cfg)-1:0] rsp_core_o,
    output logic                [           Cfg.txn_id_width-1:0] rsp_txn_o,
    output logic                [kls_pkg::tracker_width(Cfg)-1:0] rsp_trk_o,

    // Events and errors
    output logic                                        event_valid_o,
    output event_t                                      event_o,
    output logic                                        tag_error_valid_o,
    output kls_pkg::err_e                               tag_error_o,
    output logic          [kls_pkg::way_width(Cfg)-1:0] tag_error_way_o,
    output logic                                        data_error_valid_o,
    output kls_pkg::err_e                               data_error_o,
    output logic          [kls_pkg::way_width(Cfg)-1:0] data_error_way_o,
    output logic          [kls_pkg::set_width(Cfg)-1:0] error_set_o,

    // Sharer pool credits and events
    input  logic                                            credit_grant_i,
    input  logic          [kls_pkg::tracker_width(Cfg)-1:0] credit_tracker_i,
    output logic                                            pool_take_o,
    output logic          [   kls_pkg::part_width(Cfg)-1:0] pool_take_part_o,
    output logic                                            pool_free_o,
    output logic          [   kls_pkg::part_width(Cfg)-1:0] pool_free_part_o,
    output logic                                            pool_return_o,
    output logic          [   kls_pkg::part_width(Cfg)-1:0] pool_return_part_o,
    output logic          [                            1:0] snp_held_o,
    output logic                                            pool_error_valid_o,
    output kls_pkg::err_e                                   pool_error_o,
    output logic          [    kls_pkg::set_width(Cfg)-1:0] pool_error_set_o,
    output logic          [    kls_pkg::way_width(Cfg)-1:0] pool_error_way_o
);

  `KLS_SLICE_TYPES(Cfg)
  `KLS_CORE_TYPES(Cfg)
  `KLS_TAG_STAGE_TYPES(Cfg)

  localparam int unsigned Ways = Cfg.ways;
  localparam int unsigned SetWidth = kls_pkg::set_width(Cfg);

  typedef struct packed {
    logic   valid;
    logic   init;
    issue_t op;
    set_t   set;
  } s1_t;

  typedef struct packed {
    logic      valid;
    logic      init;
    issue_t    op;
    set_t      set;
    trk_vec_t  victim_match;
    way_mask_t held;
    part_t     alloc_part;
    way_mask_t stash_pending;
    logic      wb_hit;
    wb_idx_t   wb_idx;
    pw_vec_t   pending;
    logic      wb_freed;
  } s2_t;

  typedef struct packed {
    logic                valid;
    logic                commit;
    issue_t              op;
    set_t                set;
    logic                da_read;
    way_t                da_way;
    logic                data_rsp;
    kls_pkg::core_data_e data_type;
    logic                from_buffer;
    poison_t             entry_poison;
    logic                comp_rsp;
    kls_pkg::core_rsp_e  comp_type;
    logic                io_fill;
    logic                victim_wb;
    wb_idx_t             victim_wb_idx;
    poison_t             victim_poison;
    hold_t               hold;
    logic                tag_error;
    kls_pkg::err_e       tag_error_code;
    way_t                tag_error_way;
    logic                victim_pool;
    line_addr_t          snoop_addr;
    logic                snoop_to_wb;
    wb_idx_t             snoop_wb_idx;
    logic                pool_error;
    kls_pkg::err_e       pool_error_code;
    way_t                pool_way;
  } s5_t;

  typedef struct packed {
    logic          valid;
    logic          victim_pool;
    trk_t          tracker;
    set_t          set;
    line_addr_t    snoop_addr;
    logic          snoop_to_wb;
    wb_idx_t       snoop_wb_idx;
    logic          pool_error;
    kls_pkg::err_e pool_error_code;
    way_t          pool_way;
  } s6_t;

  typedef struct packed {
    logic     write;
    set_t     set;
    set_row_t row;
  } bypass_t;

  issue_t   issue;
  s1_t      s1_q;
  s2_t      s2_q;
  s3_t      s3_q;
  s4_t      s4_q;
  s5_t      s5_q;
  s6_t      s6_q;
  s6_t      s6_d;
  bypass_t  s5_bypass_q;
  bypass_t  w1_bypass_q;
  s1_t      s1_d;
  s2_t      s2_d;
  s3_t      s3_d;
  s4_t      s4_d;
  s5_t      s5_d;
  line_t    s4_line_q;
  poison_t  s4_poison_q;
  line_t    s5_line_q;
  poison_t  s5_poison_q;
  trk_vec_t retire_mask;
  pw_vec_t  pw_done_mask;

  assign issue = issue_t'(issue_i);
  assign retire_mask = retire_valid_i ? (trk_vec_t'(1) << retire_trk_i) : '0;
  assign pw_done_mask = pw_done_valid_i ? (pw_vec_t'(1) << pw_done_idx_i) : '0;

  // S0: pick the operation and read the arrays
  logic    scrub_pending_q;
  logic    scrub_sent_q;
  trk_t    scrub_trk_q;
  set_t    scrub_set_q;
  way_t    scrub_way_q;
  poison_t scrub_poison_q;
  line_t   scrub_line_q;
  line_t   fwd_line_q;
  poison_t fwd_poison_q;
  logic    scrub_take;

  // A scrub or map pass goes ahead of the trackers, which can wait a cycle.
  issue_t maint_pass;
  logic   scrub_issue;
  issue_t scrub_pass;

  assign maint_pass = issue_t'(maint_pass_i);
  assign init_ready_o = init_valid_i;
  assign scrub_issue = scrub_pending_q && !scrub_sent_q && !init_valid_i;
  assign maint_ready_o = !init_valid_i && !scrub_issue;
  assign issue_ready_o = !init_valid_i && !scrub_issue && !maint_valid_i;

  always_comb begin
    scrub_pass = '0;
    scrub_pass.tracker = scrub_trk_q;
    scrub_pass.pass = kls_pkg::PassScrub;
    scrub_pass.op = kls_pkg::ReqDelete;
    scrub_pass.addr = line_addr_t'(scrub_set_q);
    scrub_pass.way = scrub_way_q;
    scrub_pass.scrub_poison = scrub_poison_q;
  end

  always_comb begin
    s1_d = '0;
    s1_d.valid = init_valid_i || scrub_issue || maint_valid_i || issue_valid_i;
    s1_d.init = init_valid_i;
    if (init_valid_i) begin
      s1_d.set = init_set_i;
      s1_d.op.pass = kls_pkg::PassInit;
    end else if (scrub_issue) begin
      s1_d.op  = scrub_pass;
      s1_d.set = scrub_set_q;
    end else if (maint_valid_i) begin
      s1_d.op  = maint_pass;
      s1_d.set = maint_pass.addr[SetWidth-1:0];
    end else begin
      s1_d.op  = issue;
      s1_d.set = issue.addr[SetWidth-1:0];
    end
  end

  // S1: compare the line with trackers and the memory port
  assign trk_cmp_line_o = s1_q.op.addr;
  assign trk_cmp_set_o = s1_q.set;
  assign trk_cmp_part_o = s2_d.alloc_part;
  assign cmp_addr_o = s1_q.op.addr;

  always_comb begin
    s2_d = '0;
    s2_d.valid = s1_q.valid;
    s2_d.init = s1_q.init;
    s2_d.op = s1_q.op;
    s2_d.set = s1_q.set;
    s2_d.victim_match = trk_cmp_victim_i & ~retire_mask;
    s2_d.held = trk_cmp_held_i;
    // Allocate an I/O write in its target partition
    s2_d.alloc_part = (s1_q.op.op == kls_pkg::ReqIoWrite) ? s1_q.op.target_part : s1_q.op.part;
    s2_d.stash_pending = trk_cmp_stash_i;
    s2_d.wb_hit = cmp_wb_hit_i;
    s2_d.wb_idx = cmp_wb_idx_i;
    s2_d.pending = cmp_pw_vec_i & ~pw_done_mask;
    s2_d.wb_freed = wb_freed_i;
  end

  // Raw entries of S1 for the pool lookup
  tag_entry_t [Ways-1:0] s1_raw;

  // S2: correct the row and apply writes it has not seen
  set_row_t              s2_row_read;
  way_mask_t             s2_corrected;
  logic                  s2_map_corrected;

  kls_tag_arrays #(
      .Cfg    (Cfg),
      .row_t  (set_row_t),
      .entry_t(tag_entry_t)
  ) u_arrays (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .read_i           (s1_d.valid),
      .read_set_i       (s1_d.set),
      .raw_o            (s1_raw),
      .s1_valid_i       (s1_q.valid),
      .row_o            (s2_row_read),
      .tag_corrected_o  (s2_corrected),
      .map_corrected_o  (s2_map_corrected),
      .write_set_valid_i(s4_q.valid && s4_q.write),
      .write_set_i      (s4_q.set),
      .tag_we_i         (s4_q.tag_we),
      .tags_i           (s4_q.row.tags),
      .repl_we_i        (s4_q.repl_we),
      .repl_i           (s4_q.row.repl),
      .map_we_i         (s4_q.map_we),
      .map_i            (s4_q.row.deleted)
  );

  // Compare the tag with every way of a row
  function automatic way_mask_t tag_hits(tag_entry_t [Ways-1:0] tags, way_mask_t fatal, tag_t tag);
    way_mask_t tag_match;
    for (int unsigned way = 0; way < Ways; way++) begin
      tag_match[way] = tags[way].valid && !fatal[way] && tags[way].tag == tag;
    end
    return tag_match;
  endfunction

  // Mark the ways of a row whose entry belongs to a partition
  function automatic way_mask_t part_ways(tag_entry_t [Ways-1:0] tags, part_t part);
    way_mask_t match;
    for (int unsigned way = 0; way < Ways; way++) begin
      match[way] = tags[way].part == part;
    end
    return match;
  endfunction

  // Precompute what S3 would otherwise compare
  // S3 takes the row of S4 when S4 writes its set. That row is the one S3 works on now, changed by
  // its fill or initialization, so the tag is compared with it here as well.
  tag_t                  s2_tag;
  set_row_t              s2_bypassed;
  tag_entry_t [Ways-1:0] s3_tags;
  way_mask_t             s3_fatal;
  way_mask_t             s2_hits_ahead;
  way_mask_t             s2_own_hits_ahead;
  way_mask_t             s2_held;
  logic                  s2_s5_victim;
  logic                  s2_w1_victim;

  assign s2_tag = s2_q.op.addr[kls_pkg::line_addr_width(Cfg)-1:SetWidth];

  // Report a corrected tag entry once
  // A row that a write ahead replaces, or whose corrected entries the pass in S3 writes back,
  // no longer holds the error, and the tag of a deleted way is not checked.
  logic      s2_row_from_ram;
  way_mask_t s2_corrected_ahead;

  assign s2_row_from_ram = !(w1_bypass_q.write && w1_bypass_q.set == s2_q.set) &&
      !(s5_bypass_q.write && s5_bypass_q.set == s2_q.set) &&
      !(s4_q.valid && s4_q.write && s4_q.set == s2_q.set);
  assign s2_corrected_ahead = !s2_row_from_ram ? '1 :
      (s3_q.valid && !s3_q.init && s3_q.set == s2_q.set) ? s3_q.corrected : '0;

  always_comb begin
    s2_bypassed = s2_row_read;
    if (w1_bypass_q.write && w1_bypass_q.set == s2_q.set) begin
      s2_bypassed = w1_bypass_q.row;
    end
    if (s5_bypass_q.write && s5_bypass_q.set == s2_q.set) begin
      s2_bypassed = s5_bypass_q.row;
    end
    if (s4_q.valid && s4_q.write && s4_q.set == s2_q.set) begin
      s2_bypassed = s4_q.row;
    end
  end

  assign s3_tags = (s4_q.valid && s4_q.write && s3_q.same_set_ahead) ? s4_q.row.tags : s3_q.row.tags;
  assign s3_fatal = (s4_q.valid && s4_q.write && s3_q.same_set_ahead) ? s4_q.row.fatal :
      s3_q.row.fatal;

  logic s3_isolate_retry;

  always_comb begin
    s2_hits_ahead = tag_hits(s3_tags, s3_fatal, s2_tag);
    if (s3_q.valid && !s3_q.init && s3_q.op.pass == kls_pkg::PassFill) begin
      s2_hits_ahead[s3_q.op.way] = s3_q.op.op != kls_pkg::ReqDelete && !s3_isolate_retry &&
          s3_q.op.addr[kls_pkg::line_addr_width(Cfg)-1:SetWidth] == s2_tag;
    end
    if (s3_q.valid && s3_q.init) begin
      s2_hits_ahead = '0;
    end
  end

  // Find the hits in entries of the operation's own partition, for a background eviction
  // A fill in S3 writes its way for the partition of the operation there.
  always_comb begin
    s2_own_hits_ahead = s2_hits_ahead & part_ways(s3_tags, s2_q.alloc_part);
    if (s3_q.valid && !s3_q.init && s3_q.op.pass == kls_pkg::PassFill) begin
      s2_own_hits_ahead[s3_q.op.way] = s2_hits_ahead[s3_q.op.way] &&
          s3_q.alloc_part == s2_q.alloc_part;
    end
  end

  // Collect the ways and victims that S5 and the stage after will hold
  always_comb begin
    s2_held = s2_q.held;
    if (s4_q.hold.valid && s4_q.hold.hold && s4_q.hold.set == s2_q.set) begin
      s2_held[s4_q.hold.way] = 1'b1;
    end
    if (s5_q.hold.valid && s5_q.hold.hold && s5_q.hold.set == s2_q.set) begin
      s2_held[s5_q.hold.way] = 1'b1;
    end
  end

  assign s2_s5_victim = s4_q.hold.valid && s4_q.hold.victim &&
      s4_q.hold.victim_addr == s2_q.op.addr;
  assign s2_w1_victim = s5_q.hold.valid && s5_q.hold.victim &&
      s5_q.hold.victim_addr == s2_q.op.addr;

  // Count the stashed lines of the target partition
  // Ways that S4, S5 or a tracker holds for a stash fill count as stashed already, so two stashes
  // in flight never pass the quota together.
  way_mask_t s2_stash_ways;
  way_mask_t s2_stash_valid;
  part_t [Ways-1:0] s2_stash_part;
  way_mask_t s2_stash_hits;
  logic s2_stash_permit;
  logic s2_stash_room;
  way_mask_t s2_place_ways;

  always_comb begin
    s2_stash_ways = s2_q.stash_pending;
    if (s4_q.hold.valid && s4_q.hold.stash && s4_q.hold.set == s2_q.set &&
        s4_q.hold.part == s2_q.alloc_part) begin
      s2_stash_ways[s4_q.hold.way] = 1'b1;
    end
    if (s5_q.hold.valid && s5_q.hold.stash && s5_q.hold.set == s2_q.set &&
        s5_q.hold.part == s2_q.alloc_part) begin
      s2_stash_ways[s5_q.hold.way] = 1'b1;
    end
    for (int unsigned way = 0; way < Ways; way++) begin
      s2_stash_valid[way] = s2_bypassed.tags[way].valid || s2_stash_ways[way];
      s2_stash_part[way]  = s2_stash_ways[way] ? s2_q.alloc_part : s2_bypassed.tags[way].part;
    end
  end

  assign s2_stash_hits = tag_hits(s2_bypassed.tags, s2_bypassed.fatal, s2_tag);

  kls_stash #(
      .Cfg       (Cfg),
      .part_cfg_t(part_cfg_t)
  ) u_stash (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (s2_q.valid && !s2_q.init),
      .init_done_i  (init_done_i),
      .part_cfg_i   (part_cfg_i),
      .source_part_i(s2_q.op.part),
      .target_part_i(s2_q.alloc_part),
      .line_valid_i (s2_stash_valid),
      .line_stash_i (s2_stash_ways | stash_bits(s2_bypassed.tags)),
      .line_part_i  (s2_stash_part),
      .hits_i       (s2_stash_hits & ~s2_stash_ways),
      .permit_o     (s2_stash_permit),
      .room_o       (s2_stash_room),
      .place_ways_o (s2_place_ways)
  );

  function automatic way_mask_t stash_bits(tag_entry_t [Ways-1:0] tags);
    way_mask_t bits;
    for (int unsigned way = 0; way < Ways; way++) begin
      bits[way] = tags[way].stash;
    end
    return bits;
  endfunction

  // Find the pool pointer of the entry S3 works on
  way_mask_t  s2_entry_select;
  tag_entry_t s2_entry;
  logic       s2_pool;
  logic       s2_pool_known;
  logic       s2_pool_from_ram;
  core_vec_t  s2_pool_vector;

  assign s2_entry_select = (s2_q.op.pass == kls_pkg::PassLookup) ? tag_hits(
      s2_bypassed.tags, s2_bypassed.fatal, s2_tag
  ) : way_mask_t'(1) << s2_q.op.way;

  always_comb begin
    s2_entry = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      s2_entry |= s2_bypassed.tags[way] & {$bits(tag_entry_t) {s2_entry_select[way]}};
    end
  end

  assign s2_pool = s2_q.valid && !s2_q.init && s2_entry_select != '0 && s2_entry.valid &&
      s2_entry.dir_mode == kls_pkg::DirPool;

  // Keep the credit of each tracker from its admission to its return or conversion
  trk_vec_t credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      if (s4_q.valid && s4_q.credit_clear) begin
        credit_q[s4_q.op.tracker] <= 1'b0;
      end
      if (credit_grant_i) begin
        credit_q[credit_tracker_i] <= 1'b1;
      end
    end
  end

  always_comb begin
    s3_d = '0;
    s3_d.valid = s2_q.valid;
    s3_d.init = s2_q.init;
    s3_d.op = s2_q.op;
    s3_d.set = s2_q.set;
    s3_d.victim_match = s2_q.victim_match & ~retire_mask;
    s3_d.later_victim = s2_s5_victim || s2_w1_victim;
    s3_d.later_owner = s2_s5_victim ? s4_q.hold.tracker : s5_q.hold.tracker;
    s3_d.held = s2_held;
    s3_d.alloc_part = s2_q.alloc_part;
    s3_d.stash_permit = s2_stash_permit;
    s3_d.stash_room = s2_stash_room;
    s3_d.place_ways = s2_place_ways & ~s2_stash_ways;
    s3_d.wb_hit = s2_q.wb_hit;
    // Mark reads that take a missed line from a writeback entry
    s3_d.forward = s2_q.wb_hit && s2_q.op.pass == kls_pkg::PassLookup &&
        s2_q.op.op inside {kls_pkg::ReqReadShared, kls_pkg::ReqReadUnique, kls_pkg::ReqCleanUnique,
                           kls_pkg::ReqIoRead};
    s3_d.wb_idx = s2_q.wb_idx;
    s3_d.forward_busy = buf_busy_i[s2_q.wb_idx];
    s3_d.pending = s2_q.pending & ~pw_done_mask;
    s3_d.wb_freed = s2_q.wb_freed || wb_freed_i;
    s3_d.row = s2_bypassed;
    s3_d.hits = tag_hits(s2_bypassed.tags, s2_bypassed.fatal, s2_tag);
    s3_d.same_set_ahead = s3_q.set == s2_q.set;
    s3_d.hits_ahead = s2_hits_ahead;
    s3_d.own_hits = s3_d.hits & part_ways(s2_bypassed.tags, s2_q.alloc_part);
    s3_d.own_hits_ahead = s2_own_hits_ahead;
    s3_d.record_own = s2_q.op.line_state.part == s2_q.alloc_part;
    s3_d.way_select = way_mask_t'(1) << s2_q.op.way;
    s3_d.evict_in_mask = s2_q.op.background_evict &&
        part_cfg_i[s2_q.alloc_part].way_mask[s2_q.op.way];
    s3_d.maint_kept = trk_kept_i;
    s3_d.corrected = s2_corrected & ~s2_row_read.deleted & ~s2_corrected_ahead;
    s3_d.map_corrected = s2_map_corrected && !s2_row_read.map_fatal;
    s3_d.credit = credit_q[s2_q.op.tracker];
    s3_d.fatal_open = s2_bypassed.fatal & ~s2_bypassed.deleted & ~{Ways{s2_bypassed.map_fatal}};
    s3_d.held_live = s2_held;
    if (retire_hold_i && retire_set_i == s2_q.set) begin
      s3_d.held_live[retire_way_i] = 1'b0;
    end
    s3_d.pool_known = s2_pool_known;
    s3_d.pool_from_ram = s2_pool_from_ram;
    s3_d.pool_vector = s2_pool_vector;
  end

  // Sharer pool: read at S1, bypass at S2, take at S3, write and free at S4
  logic      pool_take_valid;
  pool_idx_t pool_take_index;
  logic      pool_take;
  core_vec_t pool_read_vector;
  logic      pool_read_corrected;
  logic      pool_read_uncorrectable;

  kls_pool_port #(
      .Cfg    (Cfg),
      .entry_t(tag_entry_t)
  ) u_pool_port (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .s1_valid_i          (s1_q.valid && !s1_q.init),
      .s1_tag_i            (s1_q.op.addr[kls_pkg::line_addr_width(Cfg)-1:SetWidth]),
      .s1_raw_i            (s1_raw),
      .s2_pool_i           (s2_pool),
      .s2_index_i          (pool_idx_t'(s2_entry.dir)),
      .s2_known_o          (s2_pool_known),
      .s2_from_ram_o       (s2_pool_from_ram),
      .s2_vector_o         (s2_pool_vector),
      .read_vector_o       (pool_read_vector),
      .read_corrected_o    (pool_read_corrected),
      .read_uncorrectable_o(pool_read_uncorrectable),
      .take_valid_o        (pool_take_valid),
      .take_index_o        (pool_take_index),
      .take_i              (pool_take),
      .write_i             (s4_q.valid && s4_q.pool_write),
      .write_index_i       (s4_q.pool_write_index),
      .write_vector_i      (s4_q.pool_write_vector),
      .free_i              (s4_q.valid && s4_q.pool_free),
      .free_index_i        (s4_q.pool_free_index),
      .victim_read_i       (s4_q.valid && s4_q.victim_pool),
      .victim_index_i      (s4_q.victim_pool_index)
  );

  assign pool_take_o = pool_take;
  assign pool_take_part_o = s3_q.op.part;
  assign pool_free_o = s4_q.valid && s4_q.pool_free;
  assign pool_free_part_o = s4_q.pool_free_part;
  assign pool_return_o = s4_q.valid && s4_q.credit_return;
  assign pool_return_part_o = s4_q.op.part;

  // Bound the writeback entries of no-allocate unique reads
  logic                      bound_take;
  logic [Cfg.partitions-1:0] bound_full;

  kls_wb_bound #(
      .Cfg(Cfg)
  ) u_wb_bound (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .take_valid_i(bound_take),
      .take_idx_i  (wb_alloc_idx_i),
      .take_part_i (s3_q.op.part),
      .free_i      (wb_free_i),
      .full_o      (bound_full),
      .freed_o     (wb_bound_freed_o)
  );

  // S3: decide the pass
  kls_tag_decide #(
      .Cfg       (Cfg),
      .part_cfg_t(part_cfg_t),
      .s3_port_t (s3_t),
      .s4_port_t (s4_t)
  ) u_decide (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_i),
      .part_cfg_i      (part_cfg_i),
      .occupancy_o     (occupancy_o),
      .s3_i            (s3_q),
      .next_part_i     (s2_q.alloc_part),
      .s4_i            (s4_q),
      .s4_o            (s4_d),
      .retire_mask_i   (retire_mask),
      .holders_i       (trk_holders_i),
      .pw_done_mask_i  (pw_done_mask),
      .wb_freed_i      (wb_freed_i),
      .lb_pipe_poison_i(lb_pipe_poison_i),
      .retire_hold_i   (retire_hold_i),
      .retire_set_i    (retire_set_i),
      .retire_way_i    (retire_way_i),
      .isolate_retry_o (s3_isolate_retry),
      .data_avail_i    (data_avail_i),
      .rsp_avail_i     (rsp_avail_i),
      .snp_avail_i     (snp_avail_i),
      .wb_avail_evict_i(wb_avail_evict_i),
      .wb_avail_other_i(wb_avail_other_i),
      .line_avail_i    (line_avail_i),
      .data_reserve_o  (data_reserve_o),
      .rsp_reserve_o   (rsp_reserve_o),
      .wb_alloc_valid_o(wb_alloc_valid_o),
      .wb_alloc_evict_o(wb_alloc_evict_o),
      .wb_alloc_addr_o (wb_alloc_addr_o),
      .wb_alloc_idx_i  (wb_alloc_idx_i),
      .bound_full_i    (bound_full),
      .bound_take_o    (bound_take),
      .pool_vector_i   (pool_read_vector),
      .pool_fixed_i    (pool_read_corrected),
      .pool_bad_i      (pool_read_uncorrectable),
      .take_valid_i    (pool_take_valid),
      .take_index_i    (pool_take_index),
      .take_o          (pool_take),
      .snoop_busy_i    (s5_q.valid && s5_q.victim_pool)
  );

  assign lb_pipe_trk_o  = s3_q.op.tracker;

  // Read a forwarded line from its writeback entry at S2 and correct it at S3
  assign buf_rd_valid_o = s3_d.valid && s3_d.forward;
  assign buf_rd_idx_o   = s2_q.wb_idx;
  assign buf_rd_used_o  = s4_d.valid && s4_d.mem_read && s4_d.forward;
  assign line_reserve_o = s4_d.valid && s4_d.victim_wb;

  always_ff @(posedge clk_i) begin
    if (s3_q.valid && s3_q.forward) begin
      fwd_line_q   <= buf_rd_data_i;
      fwd_poison_q <= buf_rd_poison_i;
    end
  end

  assign fwd_line_o = fwd_line_q;
  assign fwd_line_poison_o = fwd_poison_q;

  // S4: write the arrays, access the data array, send reads and snoops
  assign da_req_o = s4_q.valid && s4_q.da_req;
  assign da_we_o = s4_q.da_we;
  assign da_row_o = {s4_q.set, s4_q.da_way};
  assign da_wdata_o = s4_q.scrub ? scrub_line_q : s4_line_q;

  assign mem_rd_valid_o = s4_q.valid && s4_q.mem_read;
  assign mem_rd_trk_o = s4_q.op.tracker;
  assign mem_rd_addr_o = s4_q.op.addr;
  assign mem_rd_fwd_o = s4_q.forward;

  // Send the snoop of S4, or the late snoop of a victim under a pool pointer
  // S3 retries a pass whose snoop would meet a late one, so at most one is sent.
  always_comb begin
    snp_send_valid_o = s4_q.valid && s4_q.snoop;
    snp_send_op_o = s4_q.snoop_op;
    snp_send_addr_o = s4_q.snoop_addr;
    snp_send_targets_o = s4_q.snoop_targets;
    snp_send_owner_o = s4_q.snoop_owner;
    snp_send_trk_o = s4_q.op.tracker;
    snp_send_to_wb_o = s4_q.snoop_to_wb;
    snp_send_wb_idx_o = s4_q.snoop_wb_idx;
    if (s6_q.valid && s6_q.victim_pool) begin
      snp_send_valid_o = 1'b1;
      snp_send_op_o = kls_pkg::SnpInvalidate;
      snp_send_addr_o = s6_q.snoop_addr;
      snp_send_targets_o = pool_read_vector;
      snp_send_owner_o = 1'b0;
      snp_send_trk_o = s6_q.tracker;
      snp_send_to_wb_o = s6_q.snoop_to_wb;
      snp_send_wb_idx_o = s6_q.snoop_wb_idx;
    end
  end

  // Count the late snoops that hold a slot but are not sent yet
  assign snp_held_o = 2'(s4_q.valid && s4_q.victim_pool) + 2'(s5_q.valid && s5_q.victim_pool);

  assign report_valid_o = s4_q.valid && !s4_q.init && !s4_q.maint && !s4_q.scrub;

  // Show a map pass its entry and row
  assign maint_rd_valid_o = s4_q.valid && s4_q.maint;
  assign maint_entry_o = entry_t'(s4_q.row.tags[s4_q.op.way]);
  assign maint_fatal_o = s4_q.row.fatal[s4_q.op.way];
  assign maint_map_o = s4_q.row.deleted;
  assign maint_map_fatal_o = s4_q.row.map_fatal;
  assign maint_held_o = s4_q.maint_held;
  assign maint_deleted_o = s4_q.event_deleted || s4_q.maint_deleted;
  assign maint_retry_o = s4_q.isolate_retry;

  // Name the holder of an isolated entry to the trackers
  assign isolate_valid_o = s4_q.valid && s4_q.isolate_mark;
  assign isolate_set_o = s4_q.set;
  assign isolate_way_o = s4_q.isolate_way;

  assign evict_valid_o = s4_q.valid && s4_q.evict;
  assign evict_set_o = s4_q.set;
  assign evict_ways_o = s4_q.evict_ways;
  assign report_o = report_port_t'(s4_q.report);

  // Record the commit of this pass
  tag_entry_t written;

  assign written = s4_q.row.tags[s4_q.event_way];

  always_comb begin
    event_o = '0;
    event_o.kind = s4_q.event_deleted ? kls_pkg::EvDeleted : kls_pkg::EvCommit;
    event_o.hit = s4_q.event_hit;
    event_o.alloc = s4_q.event_alloc;
    event_o.opcode = s4_q.op.op;
    event_o.req_part = s4_q.op.part;
    event_o.tracker = s4_q.op.tracker;
    event_o.set = s4_q.set;
    event_o.way = s4_q.event_way;
    event_o.line_valid = written.valid && s4_q.event_written;
    event_o.line_addr = {written.valid ? written.tag : s4_q.event_old_tag, s4_q.set};
    event_o.line_part = written.part;
    event_o.line_dirty = written.dirty;
    event_o.line_stash = written.stash;
    event_o.dir_mode = written.dir_mode;
    event_o.dir = written.dir;
    event_o.err = kls_pkg::ErrNone;
    if (s4_q.event_no_alloc) begin
      event_o.kind = kls_pkg::EvNoAlloc;
      event_o.hit = 1'b0;
      event_o.alloc = 1'b0;
      event_o.way = '0;
      event_o.line_valid = 1'b0;
      event_o.line_addr = s4_q.op.addr;
      event_o.line_part = s4_q.event_part;
      event_o.line_dirty = 1'b0;
      event_o.line_stash = 1'b0;
      event_o.dir_mode = kls_pkg::DirNone;
      event_o.dir = '0;
    end
  end

  assign event_valid_o = s4_q.valid && (s4_q.commit || s4_q.isolate_retry) && s4_q.event_valid;

  always_comb begin
    s5_d = '0;
    s5_d.valid = s4_q.valid && !s4_q.init;
    s5_d.commit = s4_q.commit;
    s5_d.op = s4_q.op;
    s5_d.set = s4_q.set;
    s5_d.da_read = s4_q.da_req && !s4_q.da_we;
    s5_d.da_way = s4_q.da_way;
    s5_d.data_rsp = s4_q.data_rsp;
    s5_d.data_type = s4_q.data_type;
    s5_d.from_buffer = s4_q.from_buffer;
    s5_d.entry_poison = s4_q.entry_poison;
    s5_d.comp_rsp = s4_q.comp_rsp;
    s5_d.comp_type = s4_q.comp_type;
    s5_d.io_fill = s4_q.io_fill;
    s5_d.victim_wb = s4_q.victim_wb;
    s5_d.victim_wb_idx = s4_q.victim_wb_idx;
    s5_d.victim_poison = s4_q.victim_poison;
    s5_d.hold = s4_q.hold;
    s5_d.tag_error = s4_q.tag_error;
    s5_d.tag_error_code = s4_q.tag_error_code;
    s5_d.tag_error_way = s4_q.tag_error_way;
    s5_d.victim_pool = s4_q.victim_pool;
    s5_d.snoop_addr = s4_q.snoop_addr;
    s5_d.snoop_to_wb = s4_q.snoop_to_wb;
    s5_d.snoop_wb_idx = s4_q.snoop_wb_idx;
    s5_d.pool_error = s4_q.pool_error;
    s5_d.pool_error_code = s4_q.pool_error_code;
    s5_d.pool_way = s4_q.victim_pool ? s4_q.hold.way : s4_q.pool_error_way;
  end

  // Stage after S5: vector of a victim under a pool pointer, pool errors
  always_comb begin
    s6_d = '0;
    s6_d.valid = s5_q.valid;
    s6_d.victim_pool = s5_q.victim_pool;
    s6_d.tracker = s5_q.op.tracker;
    s6_d.set = s5_q.set;
    s6_d.snoop_addr = s5_q.snoop_addr;
    s6_d.snoop_to_wb = s5_q.snoop_to_wb;
    s6_d.snoop_wb_idx = s5_q.snoop_wb_idx;
    s6_d.pool_error = s5_q.pool_error;
    s6_d.pool_error_code = s5_q.pool_error_code;
    s6_d.pool_way = s5_q.pool_way;
  end

  // Report pool errors of the line or of the victim
  always_comb begin
    pool_error_valid_o = s6_q.valid && s6_q.pool_error;
    pool_error_o = s6_q.pool_error_code;
    if (s6_q.valid && s6_q.victim_pool && (pool_read_corrected || pool_read_uncorrectable)) begin
      pool_error_valid_o = 1'b1;
      pool_error_o = pool_read_uncorrectable ? kls_pkg::ErrPoolFatal : kls_pkg::ErrPoolCorrected;
    end
  end

  assign pool_error_set_o = s6_q.set;
  assign pool_error_way_o = s6_q.pool_way;


  // S5: data out, victim data, responses
  assign hit_valid_o = s5_q.valid && s5_q.data_rsp;
  assign hit_resp_o = s5_q.data_type;
  assign hit_no_alloc_o = 1'b0;
  assign hit_core_o = s5_q.op.core;
  assign hit_txn_o = s5_q.op.txn;
  assign hit_trk_o = s5_q.op.tracker;
  assign hit_data_o = s5_q.from_buffer ? s5_line_q : da_rdata_i;
  assign hit_poison_o = s5_q.from_buffer ? s5_poison_q : (da_uncorrectable_i | s5_q.entry_poison);

  assign rsp_valid_o = s5_q.valid && s5_q.comp_rsp;
  assign rsp_type_o = s5_q.comp_type;
  assign rsp_core_o = s5_q.op.core;
  assign rsp_txn_o = s5_q.op.txn;
  assign rsp_trk_o = s5_q.op.tracker;

  assign lb_io_valid_o = s5_q.valid && s5_q.io_fill;
  assign lb_io_trk_o = s5_q.op.tracker;
  assign lb_io_data_o = da_rdata_i;
  assign lb_io_poison_o = da_uncorrectable_i | s5_q.entry_poison;

  assign wb_fill_valid_o = s5_q.valid && s5_q.victim_wb;
  assign wb_fill_idx_o = s5_q.victim_wb_idx;
  assign wb_fill_data_o = da_rdata_i;
  assign wb_fill_poison_o = da_uncorrectable_i | s5_q.victim_poison;

  assign s5_valid_o = s5_q.valid && s5_q.commit &&
      !(s5_q.op.pass inside {kls_pkg::PassMaint, kls_pkg::PassScrub});
  assign s5_trk_o = s5_q.op.tracker;

  // Keep a hit line that needed correction until its scrub pass writes it at S4
  // One line is kept at a time. An error found while one waits is reported but not written back.
  assign scrub_take = s5_q.valid && s5_q.da_read && s5_q.data_rsp && !s5_q.from_buffer &&
      (da_corrected_i || da_uncorrectable_i != '0) && !scrub_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_pending_q <= 1'b0;
      scrub_sent_q    <= 1'b0;
      scrub_trk_q     <= '0;
      scrub_set_q     <= '0;
      scrub_way_q     <= '0;
      scrub_poison_q  <= '0;
    end else begin
      if (scrub_take) begin
        scrub_pending_q <= 1'b1;
        scrub_trk_q     <= s5_q.op.tracker;
        scrub_set_q     <= s5_q.set;
        scrub_way_q     <= s5_q.da_way;
        scrub_poison_q  <= da_uncorrectable_i;
      end
      if (scrub_issue) begin
        scrub_sent_q <= 1'b1;
      end
      if (s4_q.valid && s4_q.scrub && s4_q.isolate_retry) begin
        scrub_sent_q <= 1'b0;
      end
      if (s4_q.valid && s4_q.scrub && !s4_q.isolate_retry) begin
        scrub_pending_q <= 1'b0;
        scrub_sent_q    <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (scrub_take) begin
      scrub_line_q <= da_rdata_i;
    end
  end

  assign scrub_hold_valid_o = scrub_pending_q;
  assign scrub_hold_trk_o = scrub_trk_q;

  // Report tag and data errors of the pass at S5
  assign tag_error_valid_o = s5_q.valid && s5_q.tag_error;
  assign tag_error_o = s5_q.tag_error_code;
  assign tag_error_way_o = s5_q.tag_error_way;
  assign data_error_valid_o = s5_q.valid && s5_q.da_read &&
      (da_corrected_i || da_uncorrectable_i != '0);
  assign data_error_o = (da_uncorrectable_i != '0) ? kls_pkg::ErrDataPoisoned :
      kls_pkg::ErrDataCorrected;
  assign data_error_way_o = s5_q.da_way;
  assign error_set_o = s5_q.set;

  // Stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
      s4_q <= '0;
      s5_q <= '0;
      s6_q <= '0;
      s5_bypass_q <= '0;
      w1_bypass_q <= '0;
    end else begin
      s1_q <= s1_d;
      s2_q <= s2_d;
      s3_q <= s3_d;
      s4_q <= s4_d;
      s5_q <= s5_d;
      s6_q <= s6_d;
      s5_bypass_q <= '{write: s4_q.valid && s4_q.write, set: s4_q.set, row: s4_q.row};
      w1_bypass_q <= s5_bypass_q;
    end
  end

  // Line buffer data for writes and completions
  always_ff @(posedge clk_i) begin
    s4_line_q   <= lb_pipe_data_i;
    s4_poison_q <= lb_pipe_poison_i;
    s5_line_q   <= s4_line_q;
    s5_poison_q <= s4_poison_q;
  end


  logic unused_inputs;
  assign unused_inputs = ^{written.poison};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      maint_valid_i && maint_ready_o |-> maint_pass.pass == kls_pkg::PassMaint)
  else $error("kls_tag_pipe: maintenance input with pass kind %0d", maint_pass.pass);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      init_valid_i |-> !issue_valid_i || !issue_ready_o)
  else $error("kls_tag_pipe: init and a pass in S0 together");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_o && event_o.kind == kls_pkg::EvCommit |->
      (event_o.line_valid || event_o.opcode == kls_pkg::ReqIoWrite ||
       s4_q.op.op == kls_pkg::ReqDelete) && !(event_o.hit && event_o.alloc))
  else
    $error(
        "kls_tag_pipe: commit record of way %0d with no line or both hit and alloc", event_o.way
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni) da_req_o |-> !$isunknown(
      {da_we_o, da_row_o}
  ))
  else $error("kls_tag_pipe: unknown data array access");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {s1_q.valid, s2_q.valid, s3_q.valid, s4_q.valid, s5_q.valid}
  ))
  else $error("kls_tag_pipe: unknown stage valid");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snp_send_valid_o |-> snp_send_targets_o != '0)
  else $error("kls_tag_pipe: snoop without targets");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(s4_q.valid && s4_q.snoop && s6_q.valid && s6_q.victim_pool))
  else $error("kls_tag_pipe: snoop of S4 meets the late snoop of tracker %0d", s6_q.tracker);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(credit_grant_i && s4_q.valid && s4_q.credit_clear && s4_q.op.tracker == credit_tracker_i))
  else
    $error(
        "kls_tag_pipe: credit of tracker %0d granted while its old one clears", credit_tracker_i
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_grant_i |-> !credit_q[credit_tracker_i])
  else $error("kls_tag_pipe: tracker %0d granted a second credit", credit_tracker_i);

  // Check the S2 precomputation against the stages it stands for
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_q.valid && s4_q.valid && s4_q.write && s3_q.same_set_ahead |->
      s3_q.hits_ahead == tag_hits(
      s4_q.row.tags, s4_q.row.fatal, s3_q.op.addr[kls_pkg::line_addr_width(Cfg)-1:SetWidth]
  ))
  else $error("kls_tag_pipe: S2 hits on the row of S4 disagree with S4's row");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_q.valid && s4_q.valid && s4_q.write && s3_q.same_set_ahead |->
      s3_q.own_hits_ahead == (s3_q.hits_ahead & part_ways(
      s4_q.row.tags, s3_q.alloc_part
  )))
  else $error("kls_tag_pipe: S2 own-partition hits on the row of S4 disagree with S4's row");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_q.valid && !s3_q.init |-> s3_q.later_victim ==
      ((s5_q.hold.valid && s5_q.hold.victim && s5_q.hold.victim_addr == s3_q.op.addr) ||
       ($past(
      s5_q.hold.valid
  ) && $past(
      s5_q.hold.victim
  ) && $past(
      s5_q.hold.victim_addr
  ) == s3_q.op.addr)))
  else $error("kls_tag_pipe: S2 victim compare disagrees with S5 and the stage after");
`endif

endmodule
