// Tag pipeline
`include "kls_types.svh"
`include "kls_core_types.svh"

module kls_tag_pipe #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type issue_port_t = logic,
    parameter type report_port_t = logic,
    parameter type event_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input logic [kls_core_pkg::part_cfg_width(
Cfg.ways, Cfg.partitions
)-1:0] part_cfg_i[Cfg.partitions],
    output logic [Cfg.partitions-1:0][15:0] occupancy_o,

    // Initialization sweep
    input  logic                               init_valid_i,
    input  logic [kls_pkg::set_width(Cfg)-1:0] init_set_i,
    output logic                               init_ready_o,

    // Passes from the trackers
    input  logic        issue_valid_i,
    input  issue_port_t issue_i,
    output logic        issue_ready_o,

    // Tracker compare at S1
    output logic [kls_pkg::line_addr_width(Cfg)-1:0] trk_cmp_line_o,
    output logic [      kls_pkg::set_width(Cfg)-1:0] trk_cmp_set_o,
    input  logic [                 Cfg.trackers-1:0] trk_cmp_victim_i,
    input  logic [                     Cfg.ways-1:0] trk_cmp_held_i,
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

    // Line buffer read port
    output logic [kls_pkg::tracker_width(Cfg)-1:0] lb_pipe_trk_o,
    input  logic [         kls_pkg::LineWidth-1:0] lb_pipe_data_i,
    input  logic [      kls_pkg::BeatsPerLine-1:0] lb_pipe_poison_i,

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
    output logic [    kls_pkg::clog2_min1(Cfg.wb_entries)-1:0] wb_rd_idx_o,
    input  logic [                     kls_pkg::LineWidth-1:0] wb_rd_data_i,
    input  logic [                  kls_pkg::BeatsPerLine-1:0] wb_rd_poison_i,
    input  logic                                               pw_done_valid_i,
    input  logic [kls_pkg::clog2_min1(Cfg.pending_writes)-1:0] pw_done_idx_i,
    input  logic                                               wb_freed_i,

    // Snoops
    input  logic                                                       snp_avail_i,
    output logic                                                       snp_send_valid_o,
    output kls_pkg::snp_op_e                                           snp_send_op_o,
    output logic             [      kls_pkg::line_addr_width(Cfg)-1:0] snp_send_addr_o,
    output logic             [                          Cfg.cores-1:0] snp_send_targets_o,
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
    output logic          [kls_pkg::set_width(Cfg)-1:0] error_set_o
);

  `KLS_SLICE_TYPES(Cfg)
  `KLS_CORE_TYPES(Cfg)

  localparam int unsigned Ways = Cfg.ways;
  localparam int unsigned SetWidth = kls_pkg::set_width(Cfg);

  typedef struct packed {
    logic       valid;
    trk_t       tracker;
    set_t       set;
    logic       hold;
    way_t       way;
    logic       victim;
    line_addr_t victim_addr;
  } hold_t;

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
    logic      wb_hit;
    wb_idx_t   wb_idx;
    pw_vec_t   pending;
    logic      wb_freed;
  } s2_t;

  typedef struct packed {
    logic      valid;
    logic      init;
    issue_t    op;
    set_t      set;
    trk_vec_t  victim_match;
    way_mask_t held;
    logic      wb_hit;
    logic      forward;
    wb_idx_t   wb_idx;
    pw_vec_t   pending;
    logic      wb_freed;
    set_row_t  row;
    way_mask_t hits;
    way_mask_t corrected;
    logic      map_corrected;
  } s3_t;

  typedef struct packed {
    logic                valid;
    logic                init;
    logic                commit;
    issue_t              op;
    set_t                set;
    logic                write;
    way_mask_t           tag_we;
    logic                repl_we;
    logic                map_we;
    set_row_t            row;
    logic                da_req;
    logic                da_we;
    way_t                da_way;
    logic                mem_read;
    logic                forward;
    wb_idx_t             forward_idx;
    logic                snoop;
    kls_pkg::snp_op_e    snoop_op;
    line_addr_t          snoop_addr;
    core_vec_t           snoop_targets;
    logic                snoop_to_wb;
    wb_idx_t             snoop_wb_idx;
    report_t             report;
    logic                data_rsp;
    kls_pkg::core_data_e data_type;
    logic                from_buffer;
    poison_t             entry_poison;
    logic                comp_rsp;
    kls_pkg::core_rsp_e  comp_type;
    logic                victim_wb;
    wb_idx_t             victim_wb_idx;
    poison_t             victim_poison;
    hold_t               hold;
    logic                event_valid;
    logic                event_written;
    logic                event_hit;
    logic                event_alloc;
    way_t                event_way;
    logic                tag_error;
    kls_pkg::err_e       tag_error_code;
    way_t                tag_error_way;
  } s4_t;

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
    logic                victim_wb;
    wb_idx_t             victim_wb_idx;
    poison_t             victim_poison;
    hold_t               hold;
    logic                tag_error;
    kls_pkg::err_e       tag_error_code;
    way_t                tag_error_way;
  } s5_t;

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
  bypass_t  s5_bypass_q;
  bypass_t  w1_bypass_q;
  hold_t    w1_hold_q;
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
  assign init_ready_o = init_valid_i;
  assign issue_ready_o = !init_valid_i;

  always_comb begin
    s1_d = '0;
    s1_d.valid = init_valid_i || issue_valid_i;
    s1_d.init = init_valid_i;
    if (init_valid_i) begin
      s1_d.set = init_set_i;
      s1_d.op.pass = kls_pkg::PassInit;
    end else begin
      s1_d.op  = issue;
      s1_d.set = issue.addr[SetWidth-1:0];
    end
  end

  // S1: compare the line with trackers and the memory port
  assign trk_cmp_line_o = s1_q.op.addr;
  assign trk_cmp_set_o = s1_q.set;
  assign cmp_addr_o = s1_q.op.addr;

  always_comb begin
    s2_d = '0;
    s2_d.valid = s1_q.valid;
    s2_d.init = s1_q.init;
    s2_d.op = s1_q.op;
    s2_d.set = s1_q.set;
    s2_d.victim_match = trk_cmp_victim_i & ~retire_mask;
    s2_d.held = trk_cmp_held_i;
    s2_d.wb_hit = cmp_wb_hit_i;
    s2_d.wb_idx = cmp_wb_idx_i;
    s2_d.pending = cmp_pw_vec_i & ~pw_done_mask;
    s2_d.wb_freed = wb_freed_i;
  end

  // S2: correct the row and apply writes it has not seen
  set_row_t  s2_row_read;
  way_mask_t s2_corrected;
  logic      s2_map_corrected;

  kls_tag_arrays #(
      .Cfg    (Cfg),
      .row_t  (set_row_t),
      .entry_t(tag_entry_t)
  ) u_arrays (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .read_i           (s1_d.valid),
      .read_set_i       (s1_d.set),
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

  always_comb begin
    set_row_t bypassed;
    bypassed = s2_row_read;
    if (w1_bypass_q.write && w1_bypass_q.set == s2_q.set) begin
      bypassed = w1_bypass_q.row;
    end
    if (s5_bypass_q.write && s5_bypass_q.set == s2_q.set) begin
      bypassed = s5_bypass_q.row;
    end
    if (s4_q.valid && s4_q.write && s4_q.set == s2_q.set) begin
      bypassed = s4_q.row;
    end
    s3_d = '0;
    s3_d.valid = s2_q.valid;
    s3_d.init = s2_q.init;
    s3_d.op = s2_q.op;
    s3_d.set = s2_q.set;
    s3_d.victim_match = s2_q.victim_match & ~retire_mask;
    s3_d.held = s2_q.held;
    s3_d.wb_hit = s2_q.wb_hit;
    // Mark reads that take a missed line from a writeback entry
    s3_d.forward = s2_q.wb_hit && s2_q.op.pass == kls_pkg::PassLookup &&
        s2_q.op.op inside {kls_pkg::ReqReadShared, kls_pkg::ReqReadUnique, kls_pkg::ReqCleanUnique};
    s3_d.wb_idx = s2_q.wb_idx;
    s3_d.pending = s2_q.pending & ~pw_done_mask;
    s3_d.wb_freed = s2_q.wb_freed || wb_freed_i;
    s3_d.row = bypassed;
    s3_d.hits = tag_hits(bypassed.tags, bypassed.fatal,
                         s2_q.op.addr[kls_pkg::line_addr_width(Cfg)-1:SetWidth]);
    s3_d.corrected = s2_corrected;
    s3_d.map_corrected = s2_map_corrected && !s2_row_read.map_fatal;
  end

  // S3: take the write of the operation one stage ahead
  set_row_t   row;
  way_mask_t  hits;
  logic       hit;
  way_t       hit_way;
  line_addr_t line;
  tag_t       line_tag;
  logic       lookup;
  logic       fill;
  logic       complete;
  way_t       entry_way;
  tag_entry_t entry;

  assign line = s3_q.op.addr;
  assign line_tag = line[kls_pkg::line_addr_width(Cfg)-1:SetWidth];
  assign lookup = s3_q.valid && !s3_q.init && s3_q.op.pass == kls_pkg::PassLookup;
  assign fill = s3_q.valid && !s3_q.init && s3_q.op.pass == kls_pkg::PassFill;
  assign complete = s3_q.valid && !s3_q.init && s3_q.op.pass == kls_pkg::PassComplete;

  always_comb begin
    if (s4_q.valid && s4_q.write && s4_q.set == s3_q.set) begin
      row  = s4_q.row;
      hits = tag_hits(s4_q.row.tags, s4_q.row.fatal, line_tag);
    end else begin
      row  = s3_q.row;
      hits = s3_q.hits;
    end
  end

  // Find the hit way
  always_comb begin
    hit_way = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      if (hits[way]) begin
        hit_way = way_t'(way);
      end
    end
  end

  assign hit = hits != '0;
  assign entry_way = lookup ? hit_way : s3_q.op.way;
  assign entry = row.tags[entry_way];

  // Collect the ways held by trackers and by later stages
  way_mask_t held;
  way_mask_t blocked;

  always_comb begin
    held = s3_q.held;
    if (s4_q.hold.valid && s4_q.hold.hold && s4_q.hold.set == s3_q.set) begin
      held[s4_q.hold.way] = 1'b1;
    end
    if (s5_q.hold.valid && s5_q.hold.hold && s5_q.hold.set == s3_q.set) begin
      held[s5_q.hold.way] = 1'b1;
    end
    if (w1_hold_q.valid && w1_hold_q.hold && w1_hold_q.set == s3_q.set) begin
      held[w1_hold_q.way] = 1'b1;
    end
  end
  assign blocked = held | row.fatal | row.deleted | {Ways{row.map_fatal}};

  // Choose a victim in the requesting partition
  logic                 victim_found;
  way_t                 victim_way;
  logic                 touch;
  way_t                 touch_way;
  repl_row_t            repl_next;
  logic                 alloc_commit;
  logic                 release_commit;
  way_mask_t            line_valid;
  part_t     [Ways-1:0] line_part;

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      line_valid[way] = row.tags[way].valid;
      line_part[way]  = row.tags[way].part;
    end
  end

  kls_partition #(
      .Cfg(Cfg)
  ) u_partition (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .part_cfg_i     (part_cfg_i),
      .req_part_i     (s3_q.op.part),
      .line_valid_i   (line_valid),
      .line_part_i    (line_part),
      .blocked_i      (blocked),
      .repl_i         (row.repl),
      .victim_valid_o (victim_found),
      .victim_way_o   (victim_way),
      .touch_valid_i  (touch),
      .touch_way_i    (touch_way),
      .repl_o         (repl_next),
      .alloc_valid_i  (alloc_commit),
      .alloc_part_i   (s3_q.op.part),
      .release_valid_i(release_commit),
      .release_part_i (row.tags[victim_way].part),
      .occupancy_o    (occupancy_o)
  );


  // Decide the directory action
  logic                data_rsp;
  kls_pkg::core_data_e data_type;
  logic                data_from_buffer;
  logic                comp_rsp;
  kls_pkg::core_rsp_e  comp_type;
  logic                compack;
  logic                entry_write;
  tag_entry_t          entry_next;
  logic                write_data;
  logic                snoop;
  kls_pkg::snp_op_e    snoop_op;
  core_vec_t           snoop_targets;
  logic                alloc;
  logic                pull;
  core_vec_t           victim_targets;
  logic                victim_wb;
  tag_entry_t          victim_entry;

  assign victim_entry = row.tags[victim_way];

  kls_dir_decide #(
      .Cfg    (Cfg),
      .entry_t(tag_entry_t)
  ) u_decide (
      .pass_i            (s3_q.op.pass),
      .op_i              (s3_q.op.op),
      .core_i            (s3_q.op.core),
      .hit_i             (complete ? s3_q.op.hit : hit),
      .entry_i           (entry),
      .ack_data_i        (s3_q.op.ack_data),
      .victim_i          (victim_entry),
      .data_rsp_o        (data_rsp),
      .data_type_o       (data_type),
      .data_from_buffer_o(data_from_buffer),
      .comp_rsp_o        (comp_rsp),
      .comp_type_o       (comp_type),
      .compack_o         (compack),
      .entry_write_o     (entry_write),
      .entry_o           (entry_next),
      .write_data_o      (write_data),
      .pull_o            (pull),
      .snoop_o           (snoop),
      .snoop_op_o        (snoop_op),
      .snoop_targets_o   (snoop_targets),
      .alloc_o           (alloc),
      .victim_targets_o  (victim_targets),
      .victim_wb_o       (victim_wb)
  );

  // Resources the pass needs
  logic allocate;
  logic no_alloc;
  logic victim_valid;
  logic victim_snoop;
  logic need_wb_evict;
  logic need_wb_other;
  logic need_snoop;
  logic unique_op;

  assign unique_op = s3_q.op.op == kls_pkg::ReqReadUnique || s3_q.op.op == kls_pkg::ReqCleanUnique;
  assign allocate = lookup && alloc && victim_found;
  assign no_alloc = lookup && alloc && !victim_found;
  assign victim_valid = allocate && victim_entry.valid;
  assign victim_snoop = victim_valid && victim_targets != '0;
  assign need_wb_evict = victim_valid && victim_wb;
  assign need_wb_other = no_alloc && unique_op;
  assign need_snoop = (lookup && snoop) || victim_snoop;

  // Check hazards and resources
  kls_core_pkg::outcome_e outcome;
  kls_core_pkg::sleep_e   sleep;
  trk_t                   hazard_owner;
  pw_idx_t                pending_idx;

  kls_tag_hazard #(
      .Cfg(Cfg)
  ) u_hazard (
      .lookup_i(lookup),
      .fill_i(fill),
      .line_i(line),
      .victim_match_i(s3_q.victim_match & ~retire_mask),
      .stage_victim_i({
        w1_hold_q.valid && w1_hold_q.victim,
        s5_q.hold.valid && s5_q.hold.victim,
        s4_q.hold.valid && s4_q.hold.victim
      }),
      .stage_victim_addr_i({w1_hold_q.victim_addr, s5_q.hold.victim_addr, s4_q.hold.victim_addr}),
      .stage_tracker_i({w1_hold_q.tracker, s5_q.hold.tracker, s4_q.hold.tracker}),
      .pending_i(s3_q.pending & ~pw_done_mask),
      .wb_hit_i(s3_q.wb_hit),
      .forward_i(s3_q.forward),
      .wb_freed_i(s3_q.wb_freed || wb_freed_i),
      .data_rsp_i(data_rsp),
      .comp_rsp_i(comp_rsp),
      .need_snoop_i(need_snoop),
      .need_wb_evict_i(need_wb_evict),
      .need_wb_other_i(need_wb_other),
      .data_avail_i(data_avail_i),
      .rsp_avail_i(rsp_avail_i),
      .snp_avail_i(snp_avail_i),
      .wb_avail_evict_i(wb_avail_evict_i),
      .wb_avail_other_i(wb_avail_other_i),
      .outcome_o(outcome),
      .sleep_o(sleep),
      .owner_o(hazard_owner),
      .pending_idx_o(pending_idx)
  );

  logic commit;
  logic commit_lookup;
  logic read_op;

  assign commit = s3_q.valid && !s3_q.init && outcome == kls_core_pkg::OutCommit;
  assign commit_lookup = commit && lookup;
  assign read_op = s3_q.op.op == kls_pkg::ReqReadShared || unique_op;

  // Reserve slots and entries for S4 and S5
  assign data_reserve_o = commit && !fill && data_rsp;
  assign rsp_reserve_o = commit && !fill && comp_rsp;
  assign wb_alloc_valid_o = commit_lookup && (need_wb_evict || need_wb_other);
  assign wb_alloc_evict_o = need_wb_evict;
  assign wb_alloc_addr_o = need_wb_evict ? {victim_entry.tag, s3_q.set} : line;

  // Update replacement and occupancy
  assign touch = commit_lookup && read_op && (hit || allocate);
  assign touch_way = hit ? hit_way : victim_way;
  assign alloc_commit = commit_lookup && allocate;
  assign release_commit = commit_lookup && victim_valid;

  // Build the new row and the S4 work
  assign lb_pipe_trk_o = s3_q.op.tracker;

  always_comb begin
    tag_entry_t filled;
    way_mask_t  way_bit;

    s4_d = '0;
    s4_d.valid = s3_q.valid;
    s4_d.init = s3_q.init;
    s4_d.commit = commit;
    s4_d.op = s3_q.op;
    s4_d.set = s3_q.set;
    s4_d.row = row;

    // Write back corrected entries on every pass
    s4_d.tag_we = s3_q.corrected & ~row.fatal;
    s4_d.map_we = s3_q.map_corrected;

    if (s3_q.valid && s3_q.init) begin
      s4_d.row = '0;
      s4_d.tag_we = '1;
      s4_d.repl_we = 1'b1;
      s4_d.map_we = 1'b1;
    end

    // Fill the allocated way from the line buffer
    filled = '0;
    filled.valid = 1'b1;
    filled.poison = lb_pipe_poison_i;
    filled.part = s3_q.op.part;
    filled.tag = line_tag;
    filled.dir_mode = kls_pkg::DirOwner;
    filled.dir = dir_payload_t'(s3_q.op.core);

    way_bit = way_mask_t'(1) << entry_way;

    if (commit && fill) begin
      s4_d.row.tags[entry_way]  = filled;
      s4_d.row.fatal[entry_way] = 1'b0;
      s4_d.tag_we |= way_bit;
      s4_d.da_req = 1'b1;
      s4_d.da_we = 1'b1;
      s4_d.da_way = entry_way;
      s4_d.event_valid = 1'b1;
      s4_d.event_written = 1'b1;
      s4_d.event_alloc = 1'b1;
      s4_d.event_way = entry_way;
    end

    if (commit && !fill && entry_write) begin
      s4_d.row.tags[entry_way] = entry_next;
      if (write_data) begin
        s4_d.row.tags[entry_way].poison = lb_pipe_poison_i;
      end
      s4_d.tag_we |= way_bit;
      s4_d.event_valid = 1'b1;
      s4_d.event_written = 1'b1;
      s4_d.event_hit = lookup ? hit : s3_q.op.hit;
      s4_d.event_way = entry_way;
    end

    if (touch) begin
      s4_d.row.repl = repl_next;
      s4_d.repl_we  = 1'b1;
    end

    s4_d.write = s4_d.tag_we != '0 || s4_d.repl_we || s4_d.map_we;

    // Data array access
    if (commit && !fill) begin
      if (write_data) begin
        s4_d.da_req = 1'b1;
        s4_d.da_we  = 1'b1;
        s4_d.da_way = entry_way;
      end else if (data_rsp) begin
        s4_d.da_req = 1'b1;
        s4_d.da_way = entry_way;
      end else if (need_wb_evict) begin
        s4_d.da_req = 1'b1;
        s4_d.da_way = victim_way;
      end
    end

    // Memory read and snoops
    s4_d.mem_read = commit_lookup && alloc;
    s4_d.forward = s3_q.forward;
    s4_d.forward_idx = s3_q.wb_idx;
    if (commit_lookup && snoop) begin
      s4_d.snoop = 1'b1;
      s4_d.snoop_op = snoop_op;
      s4_d.snoop_addr = line;
      s4_d.snoop_targets = snoop_targets;
    end else if (commit_lookup && victim_snoop) begin
      s4_d.snoop = 1'b1;
      s4_d.snoop_op = kls_pkg::SnpInvalidate;
      s4_d.snoop_addr = {victim_entry.tag, s3_q.set};
      s4_d.snoop_targets = victim_targets;
      s4_d.snoop_to_wb = need_wb_evict;
      s4_d.snoop_wb_idx = wb_alloc_idx_i;
    end

    // S5 work
    s4_d.data_rsp = commit && !fill && data_rsp;
    s4_d.data_type = data_type;
    s4_d.from_buffer = data_from_buffer;
    s4_d.entry_poison = entry.poison;
    s4_d.comp_rsp = commit && !fill && comp_rsp;
    s4_d.comp_type = comp_type;
    s4_d.victim_wb = commit_lookup && need_wb_evict;
    s4_d.victim_wb_idx = wb_alloc_idx_i;
    s4_d.victim_poison = victim_entry.poison;

    // Ways and victims this pass holds
    s4_d.hold.valid = commit_lookup;
    s4_d.hold.tracker = s3_q.op.tracker;
    s4_d.hold.set = s3_q.set;
    s4_d.hold.hold = hit || allocate;
    s4_d.hold.way = hit ? hit_way : victim_way;
    s4_d.hold.victim = victim_valid;
    s4_d.hold.victim_addr = {victim_entry.tag, s3_q.set};

    // Tracker report
    s4_d.report.tracker = s3_q.op.tracker;
    s4_d.report.pass = s3_q.op.pass;
    s4_d.report.outcome = outcome;
    s4_d.report.sleep = sleep;
    s4_d.report.sleep_tracker = hazard_owner;
    s4_d.report.sleep_pending = pending_idx;
    s4_d.report.way = hit ? hit_way : victim_way;
    s4_d.report.hit = lookup && hit;
    s4_d.report.hold = lookup && (hit || allocate);
    s4_d.report.pull = lookup && pull;
    s4_d.report.victim = victim_valid;
    s4_d.report.victim_tag = victim_entry.tag;
    s4_d.report.victim_dirty = victim_entry.dirty;
    s4_d.report.victim_wb = need_wb_evict;
    s4_d.report.victim_wb_idx = wb_alloc_idx_i;
    s4_d.report.snoop = (lookup && snoop) || victim_snoop;
    s4_d.report.snoop_victim = victim_snoop;
    s4_d.report.mem_read = lookup && alloc;
    s4_d.report.fill = allocate;
    s4_d.report.compack = compack || (lookup && alloc);
    s4_d.report.miss_send = lookup && alloc;
    s4_d.report.miss_resp = (s3_q.op.op == kls_pkg::ReqReadShared) ?
        (allocate ? kls_pkg::DataExclusive : kls_pkg::DataShared) : kls_pkg::DataUnique;
    s4_d.report.no_alloc = no_alloc;
    s4_d.report.other_wb = need_wb_other;
    s4_d.report.other_wb_idx = wb_alloc_idx_i;

    // Tag and map errors of this pass
    if (s3_q.valid && !s3_q.init) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        if (s3_q.corrected[way] && !s4_d.tag_error) begin
          s4_d.tag_error = 1'b1;
          s4_d.tag_error_code = kls_pkg::ErrTagCorrected;
          s4_d.tag_error_way = way_t'(way);
        end
      end
      for (int unsigned way = 0; way < Ways; way++) begin
        if (s3_q.row.fatal[way]) begin
          s4_d.tag_error = 1'b1;
          s4_d.tag_error_code = kls_pkg::ErrTagFatal;
          s4_d.tag_error_way = way_t'(way);
        end
      end
      if (s3_q.row.map_fatal) begin
        s4_d.tag_error = 1'b1;
        s4_d.tag_error_code = kls_pkg::ErrMapFatal;
        s4_d.tag_error_way = '0;
      end else if (s3_q.map_corrected && !s4_d.tag_error) begin
        s4_d.tag_error = 1'b1;
        s4_d.tag_error_code = kls_pkg::ErrMapCorrected;
        s4_d.tag_error_way = '0;
      end
    end
  end

  // S4: write the arrays, access the data array, send reads and snoops
  assign da_req_o = s4_q.valid && s4_q.da_req;
  assign da_we_o = s4_q.da_we;
  assign da_row_o = {s4_q.set, s4_q.da_way};
  assign da_wdata_o = s4_line_q;

  assign mem_rd_valid_o = s4_q.valid && s4_q.mem_read;
  assign mem_rd_trk_o = s4_q.op.tracker;
  assign mem_rd_addr_o = s4_q.op.addr;
  assign mem_rd_fwd_o = s4_q.forward;
  assign wb_rd_idx_o = s4_q.forward_idx;

  assign snp_send_valid_o = s4_q.valid && s4_q.snoop;
  assign snp_send_op_o = s4_q.snoop_op;
  assign snp_send_addr_o = s4_q.snoop_addr;
  assign snp_send_targets_o = s4_q.snoop_targets;
  assign snp_send_trk_o = s4_q.op.tracker;
  assign snp_send_to_wb_o = s4_q.snoop_to_wb;
  assign snp_send_wb_idx_o = s4_q.snoop_wb_idx;

  assign report_valid_o = s4_q.valid && !s4_q.init;
  assign report_o = report_port_t'(s4_q.report);

  // Record the commit of this pass
  tag_entry_t written;

  assign written = s4_q.row.tags[s4_q.event_way];

  always_comb begin
    event_o = '0;
    event_o.kind = kls_pkg::EvCommit;
    event_o.hit = s4_q.event_hit;
    event_o.alloc = s4_q.event_alloc;
    event_o.opcode = s4_q.op.op;
    event_o.req_part = s4_q.op.part;
    event_o.tracker = s4_q.op.tracker;
    event_o.set = s4_q.set;
    event_o.way = s4_q.event_way;
    event_o.line_valid = written.valid && s4_q.event_written;
    event_o.line_addr = {written.tag, s4_q.set};
    event_o.line_part = written.part;
    event_o.line_dirty = written.dirty;
    event_o.line_stash = written.stash;
    event_o.dir_mode = written.dir_mode;
    event_o.dir = written.dir;
    event_o.err = kls_pkg::ErrNone;
  end

  assign event_valid_o = s4_q.valid && s4_q.commit && s4_q.event_valid;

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
    s5_d.victim_wb = s4_q.victim_wb;
    s5_d.victim_wb_idx = s4_q.victim_wb_idx;
    s5_d.victim_poison = s4_q.victim_poison;
    s5_d.hold = s4_q.hold;
    s5_d.tag_error = s4_q.tag_error;
    s5_d.tag_error_code = s4_q.tag_error_code;
    s5_d.tag_error_way = s4_q.tag_error_way;
  end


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

  assign wb_fill_valid_o = s5_q.valid && s5_q.victim_wb;
  assign wb_fill_idx_o = s5_q.victim_wb_idx;
  assign wb_fill_data_o = da_rdata_i;
  assign wb_fill_poison_o = da_uncorrectable_i | s5_q.victim_poison;

  assign s5_valid_o = s5_q.valid && s5_q.commit;
  assign s5_trk_o = s5_q.op.tracker;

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
      s5_bypass_q <= '0;
      w1_bypass_q <= '0;
      w1_hold_q <= '0;
    end else begin
      s1_q <= s1_d;
      s2_q <= s2_d;
      s3_q <= s3_d;
      s4_q <= s4_d;
      s5_q <= s5_d;
      s5_bypass_q <= '{write: s4_q.valid && s4_q.write, set: s4_q.set, row: s4_q.row};
      w1_bypass_q <= s5_bypass_q;
      w1_hold_q <= s5_q.hold;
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
  assign unused_inputs = ^{wb_rd_data_i, wb_rd_poison_i, written.poison};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hits) || !s3_q.valid)
  else $error("kls_tag_pipe: line %h hits more than one way", line);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      init_valid_i |-> !issue_valid_i || !issue_ready_o)
  else $error("kls_tag_pipe: init and a pass in S0 together");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_commit |-> !blocked[victim_way] && !held[victim_way])
  else $error("kls_tag_pipe: victim way %0d is held or deleted", victim_way);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_commit |-> !row.deleted[victim_way] && !row.map_fatal)
  else $error("kls_tag_pipe: deleted way %0d allocated", victim_way);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup || complete |-> !(data_rsp && comp_rsp))
  else $error("kls_tag_pipe: data and dataless response for one pass");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup && snoop |-> !data_rsp && !comp_rsp && snoop_targets != '0 &&
      !snoop_targets[s3_q.op.core])
  else $error("kls_tag_pipe: snoop of line %h with a response or a bad target", line);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (lookup && hit) || (complete && s3_q.op.hit) |-> entry.dir_mode != kls_pkg::DirPool)
  else $error("kls_tag_pipe: pool mode found before the pool exists");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      complete && s3_q.op.hit |-> hits[entry_way])
  else $error("kls_tag_pipe: completion pass misses its line %h", line);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      complete && s3_q.op.op != kls_pkg::ReqWriteBack |-> s3_q.op.hit)
  else $error("kls_tag_pipe: read completion of line %h without a hit", line);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_o |-> event_o.line_valid && !(event_o.hit && event_o.alloc))
  else
    $error(
        "kls_tag_pipe: commit record of way %0d with no line or both hit and alloc", event_o.way
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni) data_reserve_o |-> data_avail_i)
  else $error("kls_tag_pipe: hit data slot reserved while none is free");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_reserve_o |-> rsp_avail_i)
  else $error("kls_tag_pipe: response slot reserved while none is free");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_alloc_valid_o |-> (wb_alloc_evict_o ? wb_avail_evict_i : wb_avail_other_i))
  else $error("kls_tag_pipe: writeback entry reserved while none is free");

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
      s3_q.valid && !s3_q.init |->
      (outcome == kls_core_pkg::OutSleep) == (sleep != kls_core_pkg::SlpNone))
  else $error("kls_tag_pipe: sleep kind %0d with outcome %0d", sleep, outcome);

  assert property (@(posedge clk_i) disable iff (!rst_ni) fill |-> outcome == kls_core_pkg::OutCommit)
  else $error("kls_tag_pipe: fill pass of tracker %0d did not commit", s3_q.op.tracker);
`endif

endmodule
