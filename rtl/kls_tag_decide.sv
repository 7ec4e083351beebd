// Tag pipeline S3 decision
`include "kls_types.svh"
`include "kls_core_types.svh"
`include "kls_tag_types.svh"

module kls_tag_decide #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type part_cfg_t = logic,
    parameter type s3_port_t = logic,
    parameter type s4_port_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Configuration
    input part_cfg_t part_cfg_i[Cfg.partitions],
    output logic [Cfg.partitions-1:0][15:0] occupancy_o,

    // Operation in S3, the one in S4, and the row S3 works on
    input  s3_port_t                                s3_i,
    input  logic     [kls_pkg::part_width(Cfg)-1:0] next_part_i,
    input  s4_port_t                                s4_i,
    output s4_port_t                                s4_o,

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

  `KLS_SLICE_TYPES(Cfg)
  `KLS_CORE_TYPES(Cfg)
  `KLS_TAG_STAGE_TYPES(Cfg)

  localparam int unsigned Ways = Cfg.ways;
  localparam int unsigned SetWidth = kls_pkg::set_width(Cfg);

  s3_t s3_q;
  s4_t s4_q;
  s4_t s4_d;

  assign s3_q = s3_t'(s3_i);
  assign s4_q = s4_t'(s4_i);
  assign s4_o = s4_port_t'(s4_d);

  // Take the write of the operation one stage ahead
  // S2 compared the tag with both rows and the sets of both stages, so only muxes remain here.
  logic       ahead;
  set_row_t   row;
  way_mask_t  hits;
  logic       hit;
  way_t       hit_way;
  line_addr_t line;
  tag_t       line_tag;
  logic       lookup;
  logic       fill;
  logic       complete;
  way_mask_t  entry_select;
  way_t       entry_way;
  tag_entry_t entry;
  logic       held_fatal;

  assign line = s3_q.op.addr;
  assign line_tag = line[kls_pkg::line_addr_width(Cfg)-1:SetWidth];
  assign lookup = s3_q.valid && !s3_q.init && s3_q.op.pass == kls_pkg::PassLookup;
  assign fill = s3_q.valid && !s3_q.init && s3_q.op.pass == kls_pkg::PassFill;
  assign complete = s3_q.valid && !s3_q.init && s3_q.op.pass == kls_pkg::PassComplete;

  // Maintenance passes: the map pass of a command, and the deletion of a line on its tracker
  logic               maint;
  kls_pkg::maint_op_e maint_op;
  logic               delete_lookup;
  logic               delete_fill;

  assign maint = s3_q.valid && !s3_q.init && s3_q.op.pass == kls_pkg::PassMaint;
  assign maint_op = s3_q.op.maint_op;
  assign delete_lookup = lookup && s3_q.op.op == kls_pkg::ReqDelete;
  assign delete_fill = fill && s3_q.op.op == kls_pkg::ReqDelete;

  // Scrub pass: write back a corrected line and poison the beats that could not be corrected
  logic    scrub;
  poison_t scrub_poison;

  assign scrub = s3_q.valid && !s3_q.init && s3_q.op.pass == kls_pkg::PassScrub;
  assign scrub_poison = s3_q.op.scrub_poison;

  assign ahead = s4_q.valid && s4_q.write && s3_q.same_set_ahead;
  assign row = ahead ? s4_q.row : s3_q.row;
  assign hits = ahead ? s3_q.hits_ahead : s3_q.hits;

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
  assign entry_way = lookup && !held_fatal ? hit_way : s3_q.op.way;
  assign entry_select = lookup && !held_fatal ? hits : s3_q.way_select;

  // Rebuild a held entry whose tag turned uncorrectable from the tracker's record
  // The tracker still knows the line and its directory state, so a completion writes the entry
  // again. A deletion takes the record of the holder it waited for and writes it in its lookup,
  // so it flushes a valid line even when the holder had no pass left.
  logic                  rebuild_write;
  tag_entry_t [Ways-1:0] tags;

  assign held_fatal = (complete || delete_lookup || delete_fill) && s3_q.op.hit &&
      row.fatal[s3_q.op.way];
  assign rebuild_write = held_fatal && (complete || delete_lookup);

  always_comb begin
    tags = row.tags;
    if (held_fatal) begin
      tags[s3_q.op.way] = '{
          valid: 1'b1,
          dirty: s3_q.op.line_state.dirty,
          stash: s3_q.op.line_state.stash,
          poison: s3_q.op.line_state.poison,
          part: s3_q.op.line_state.part,
          tag: line_tag,
          dir_mode: s3_q.op.line_state.dir_mode,
          dir: s3_q.op.line_state.dir
      };
    end
  end

  always_comb begin
    entry = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      entry |= tags[way] & {$bits(tag_entry_t) {entry_select[way]}};
    end
  end

  // Add the way held by the operation in S4
  way_mask_t held;
  way_mask_t blocked;

  always_comb begin
    held = s3_q.held;
    if (s4_q.hold.valid && s4_q.hold.hold && s3_q.same_set_ahead) begin
      held[s4_q.hold.way] = 1'b1;
    end
  end
  assign blocked = held | row.fatal | row.deleted | {Ways{row.map_fatal}};

  // Isolate one uncorrectable entry that no earlier pass has isolated
  // The pass sets the entry's map bit at S4. With no holder it also invalidates the entry and
  // reports EvDeleted, which takes the event port, so the pass itself is retried. A holder that
  // retired since S1 no longer counts, so its way is never left without a deletion.
  way_mask_t fatal_open;
  way_mask_t gone;
  way_mask_t held_live;
  logic      isolate;
  way_t      isolate_way;
  logic      isolate_held;
  logic      isolate_more;
  logic      isolate_retry;

  assign fatal_open = ahead ? s4_q.row.fatal & ~s4_q.row.deleted & ~{Ways{s4_q.row.map_fatal}} :
      s3_q.fatal_open;
  assign gone = (retire_hold_i && retire_set_i == s3_q.set) ? way_mask_t'(1) << retire_way_i : '0;

  always_comb begin
    held_live = s3_q.held_live & ~gone;
    if (s4_q.hold.valid && s4_q.hold.hold && s3_q.same_set_ahead) begin
      held_live[s4_q.hold.way] = 1'b1;
    end
  end

  always_comb begin
    isolate_way = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (fatal_open[way]) begin
        isolate_way = way_t'(way);
      end
    end
  end

  assign isolate = s3_q.valid && !s3_q.init && fatal_open != '0;
  assign isolate_held = held_live[isolate_way];
  assign isolate_more = (fatal_open & (fatal_open - 1'b1)) != '0;
  assign isolate_retry = isolate && (!isolate_held || isolate_more || maint);
  assign isolate_retry_o = isolate_retry;

  // Choose a victim in the requesting partition
  logic                  victim_found;
  way_t                  victim_way;
  way_mask_t             victim_select;
  way_mask_t             stale;
  logic                  evict_at_max;
  way_t                  evict_way;
  way_mask_t             evict_select;
  logic                  delete_hit;
  tag_entry_t            victim_entry;
  logic                  touch;
  way_t                  touch_way;
  repl_row_t             repl_next;
  logic                  alloc_commit;
  logic                  release_commit;
  part_t                 release_part;
  way_mask_t             line_valid;
  part_t      [Ways-1:0] line_part;

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      line_valid[way] = row.tags[way].valid;
      line_part[way]  = row.tags[way].part;
    end
  end

  kls_partition #(
      .Cfg       (Cfg),
      .part_cfg_t(part_cfg_t)
  ) u_partition (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .part_cfg_i     (part_cfg_i),
      .req_part_i     (s3_q.alloc_part),
      .next_part_i    (next_part_i),
      .line_valid_i   (line_valid),
      .line_part_i    (line_part),
      .blocked_i      (blocked),
      .repl_i         (row.repl),
      .victim_valid_o (victim_found),
      .victim_way_o   (victim_way),
      .victim_onehot_o(victim_select),
      .stale_o        (stale),
      .at_max_o       (evict_at_max),
      .touch_valid_i  (touch),
      .touch_way_i    (touch_way),
      .repl_o         (repl_next),
      .alloc_valid_i  (alloc_commit),
      .alloc_part_i   (s3_q.alloc_part),
      .release_valid_i(release_commit),
      .release_part_i (release_part),
      .occupancy_o    (occupancy_o)
  );

  // Decide whether an I/O write may stash
  // S2 counted the set's stashed lines, so S3 only combines flags. A write to the set by the pass
  // one stage ahead, or a stash fill it holds, is not in that count, so the pass tries again.
  logic stash_ok;
  logic stash_place;
  logic stash_retry;

  assign stash_ok = s3_q.stash_permit && s3_q.stash_room;
  assign stash_place = stash_ok && (entry_select & s3_q.place_ways) != '0;
  assign stash_retry = s3_q.op.op == kls_pkg::ReqIoWrite && (lookup || complete) &&
      s3_q.same_set_ahead && s4_q.valid &&
      ((s4_q.write && s4_q.tag_we != '0) || (s4_q.hold.valid && s4_q.hold.stash));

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
  logic                victim_held;
  logic                victim_wb;
  logic                drop;
  logic                io_stash;
  logic                io_send;
  logic                io_redo;

  // Evict the line of a deletion from its own way
  assign delete_hit = delete_lookup && (hits[s3_q.op.way] || held_fatal);
  assign evict_way = delete_lookup ? s3_q.op.way : victim_way;
  assign evict_select = delete_lookup ? s3_q.way_select : victim_select;

  always_comb begin
    victim_entry = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      victim_entry |= tags[way] & {$bits(tag_entry_t) {evict_select[way]}};
    end
  end

  // Take the pool vector from the read of S1 or from the write S2 found
  core_vec_t pool_vector;
  logic      pool_bad;
  logic      pool_fixed;
  logic      entry_pool;
  logic      pool_used;
  logic      pool_draw;
  logic      pool_write;
  core_vec_t pool_write_vector;
  logic      pool_free;
  logic      victim_pool;

  // Treat the vector of a rebuilt entry as unknown, because S1 read the pool at the corrupted pointer
  assign pool_vector = held_fatal ? '1 : s3_q.pool_from_ram ? pool_vector_i : s3_q.pool_vector;
  assign pool_bad = s3_q.pool_from_ram && pool_bad_i && !held_fatal;
  assign pool_fixed = s3_q.pool_from_ram && pool_fixed_i && !held_fatal;
  assign entry_pool = entry.valid && entry.dir_mode == kls_pkg::DirPool &&
      (lookup ? hit : complete && s3_q.op.hit);
  assign pool_used = entry_pool && !(lookup && s3_q.op.op == kls_pkg::ReqWriteBack);

  // Draw an entry for a ReadShared that completes with a credit of the line's own partition
  assign pool_draw = complete && s3_q.op.op == kls_pkg::ReqReadShared && s3_q.credit &&
      entry.part == s3_q.op.part && take_valid_i;

  kls_dir_decide #(
      .Cfg    (Cfg),
      .entry_t(tag_entry_t)
  ) u_decide (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .valid_i            (s3_q.valid && !s3_q.init),
      .init_done_i        (init_done_i),
      .pass_i             (s3_q.op.pass),
      .op_i               (s3_q.op.op),
      .core_i             (s3_q.op.core),
      .hit_i              (complete ? s3_q.op.hit : hit),
      .entry_i            (entry),
      .ack_data_i         (s3_q.op.ack_data),
      .lines_i            (tags),
      .victim_select_i    (evict_select),
      .pool_vector_i      (pool_vector),
      .pool_good_i        (!pool_bad && !held_fatal),
      .pool_draw_i        (pool_draw),
      .pool_take_index_i  (take_index_i),
      .data_rsp_o         (data_rsp),
      .data_type_o        (data_type),
      .data_from_buffer_o (data_from_buffer),
      .comp_rsp_o         (comp_rsp),
      .comp_type_o        (comp_type),
      .compack_o          (compack),
      .entry_write_o      (entry_write),
      .entry_o            (entry_next),
      .write_data_o       (write_data),
      .pool_write_o       (pool_write),
      .pool_write_vector_o(pool_write_vector),
      .pool_free_o        (pool_free),
      .pull_o             (pull),
      .snoop_o            (snoop),
      .snoop_op_o         (snoop_op),
      .snoop_targets_o    (snoop_targets),
      .stash_place_i      (stash_place),
      .stash_alloc_i      (stash_ok),
      .hint_i             (s3_q.op.hint),
      .drop_o             (drop),
      .io_stash_o         (io_stash),
      .io_send_o          (io_send),
      .io_redo_o          (io_redo),
      .alloc_o            (alloc),
      .victim_targets_o   (victim_targets),
      .victim_held_o      (victim_held),
      .victim_wb_o        (victim_wb)
  );

  // Resources the pass needs
  logic      allocate;
  way_mask_t own_hits;
  logic      evict_own;
  logic      evict_keep;
  logic      no_alloc;
  logic      victim_valid;
  logic      victim_snoop;
  logic      need_wb_evict;
  logic      need_wb_other;
  logic      need_snoop;
  logic      unique_op;
  logic      io_write;
  logic      io_read;
  logic      io_memory;
  logic      io_fill;

  assign unique_op = s3_q.op.op == kls_pkg::ReqReadUnique || s3_q.op.op == kls_pkg::ReqCleanUnique;
  assign io_write = s3_q.op.op == kls_pkg::ReqIoWrite;
  assign io_read = s3_q.op.op == kls_pkg::ReqIoRead;
  assign io_memory = lookup && io_write && !hit && !allocate;
  assign io_fill = io_send && !data_from_buffer;

  // Leave a line that the background eviction may no longer take
  // Its way can be back in the partition's mask, an I/O write can drop the line and stash it again
  // in the same way for its target partition, and the partition can fall below its maximum. A held
  // way is still waited for, and the lookup then decides again. S2 compared the partitions, and a
  // rebuilt entry takes the partition of the holder's record.
  assign own_hits = ahead ? s3_q.own_hits_ahead : s3_q.own_hits;
  assign evict_own = held_fatal ? s3_q.record_own : own_hits[s3_q.op.way];
  assign evict_keep = s3_q.op.background_evict &&
      (s3_q.evict_in_mask || !evict_own || !evict_at_max);
  assign allocate = (lookup && alloc && victim_found) ||
      (delete_hit && (!evict_keep || held[s3_q.op.way]));
  assign no_alloc = lookup && alloc && !victim_found;
  assign victim_valid = allocate && victim_entry.valid;
  assign victim_snoop = victim_valid && victim_held;
  assign victim_pool = victim_valid && victim_entry.dir_mode == kls_pkg::DirPool;
  assign need_wb_evict = victim_valid && victim_wb;
  assign need_wb_other = (no_alloc && unique_op) || io_memory;
  assign need_snoop = ((lookup || complete) && snoop) || victim_snoop;

  // Check hazards and resources
  kls_core_pkg::outcome_e hazard_outcome;
  kls_core_pkg::outcome_e outcome;
  kls_core_pkg::sleep_e   sleep;
  kls_core_pkg::sleep_e   bound_sleep;
  kls_core_pkg::sleep_e   hazard_sleep;
  trk_t                   hazard_owner;
  trk_t                   sleep_owner;
  pw_idx_t                pending_idx;
  logic                   bound_hit;

  // Hold back a no-allocate unique read of a partition at its writeback entry limit
  // It sleeps as if no entry were free, but on the partition's own wake-up, so that it does not
  // take the wake-ups of the shared entries from other partitions.
  assign bound_hit = bound_full_i[s3_q.op.part] && unique_op;
  assign bound_sleep = (hazard_sleep == kls_core_pkg::SlpWbOther && bound_hit) ?
      kls_core_pkg::SlpWbBound : hazard_sleep;

  kls_tag_hazard #(
      .Cfg(Cfg)
  ) u_hazard (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(s3_q.valid && !s3_q.init),
      .init_done_i(init_done_i),
      .lookup_i(lookup),
      .hit_i(hit),
      .fill_i(fill),
      .line_i(line),
      .victim_match_i(s3_q.victim_match & ~retire_mask_i),
      .later_victim_i(s3_q.later_victim),
      .later_owner_i(s3_q.later_owner),
      .ahead_victim_i(s4_q.hold.valid && s4_q.hold.victim),
      .ahead_victim_addr_i(s4_q.hold.victim_addr),
      .ahead_tracker_i(s4_q.hold.tracker),
      .pending_i(s3_q.pending & ~pw_done_mask_i),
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
      .wb_avail_other_i(wb_avail_other_i && !bound_hit),
      .outcome_o(hazard_outcome),
      .sleep_o(hazard_sleep),
      .owner_o(hazard_owner),
      .pending_idx_o(pending_idx)
  );

  // Retry a pass whose pool vector is unknown, or whose snoop would meet a victim's late snoop
  // S2 finds no vector when a victim took the read port or when the raw entry was stale. A victim
  // under a pool pointer sends its snoop two cycles after S4, once its vector is read.
  logic pool_retry;

  assign pool_retry = (pool_used && !s3_q.pool_known && !held_fatal) ||
      (snoop_busy_i && (((lookup || complete) && snoop) || (victim_snoop && !victim_pool)));
  // Sleep a deletion on the tracker that holds its way
  // The holders come from the trackers' compare with the maintenance command's set and way, which
  // are the deletion's own, and from the pass in S4. A holder that retired since S1 leaves the way
  // held in the S1 compare only, so the deletion then looks again at once.
  logic delete_held;
  logic delete_holder_found;
  trk_t delete_holder;
  logic delete_sleep;
  logic delete_retry;

  always_comb begin
    trk_vec_t holders;
    holders = holders_i & ~retire_mask_i & ~(trk_vec_t'(1) << s3_q.op.tracker);
    delete_holder_found = holders != '0;
    delete_holder = '0;
    for (int unsigned index = 0; index < Cfg.trackers; index++) begin
      if (holders[index]) begin
        delete_holder = trk_t'(index);
      end
    end
    if (s4_q.hold.valid && s4_q.hold.hold && s3_q.same_set_ahead &&
        s4_q.hold.way == s3_q.op.way) begin
      delete_holder_found = 1'b1;
      delete_holder = s4_q.hold.tracker;
    end
  end

  assign delete_held  = delete_hit && held[s3_q.op.way];
  assign delete_sleep = delete_held && delete_holder_found;
  assign delete_retry = delete_held && !delete_holder_found;

  // Retry a victim read while the line queue has no room, and a forward whose entry is still
  // being written
  // The line queue drains a line in every cycle in which it holds one, and the entry's writes are
  // already on their way to the banks, so neither needs a wake-up.
  logic buffer_retry;

  assign buffer_retry = (need_wb_evict && !line_avail_i) ||
      (lookup && s3_q.forward && s3_q.forward_busy);

  always_comb begin
    outcome = hazard_outcome;
    sleep = bound_sleep;
    sleep_owner = hazard_owner;
    if (isolate_retry) begin
      outcome = kls_core_pkg::OutRetry;
      sleep   = kls_core_pkg::SlpNone;
    end else if (hazard_outcome == kls_core_pkg::OutCommit && delete_sleep) begin
      outcome = kls_core_pkg::OutSleep;
      sleep = kls_core_pkg::SlpTracker;
      sleep_owner = delete_holder;
    end else if (hazard_outcome == kls_core_pkg::OutCommit &&
                 (pool_retry || stash_retry || delete_retry || buffer_retry)) begin
      outcome = kls_core_pkg::OutRetry;
    end
  end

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
  // Only no-allocate unique reads count against the bound, because I/O memory writes use the rest
  assign bound_take_o = commit_lookup && need_wb_other && !io_memory;
  assign wb_alloc_addr_o = need_wb_evict ? {victim_entry.tag, s3_q.set} : line;
  assign take_o = commit && pool_draw;

  // Update replacement and occupancy
  assign touch = commit_lookup && ((read_op && (hit || allocate)) || (io_write && allocate));
  assign touch_way = hit ? hit_way : victim_way;
  assign alloc_commit = commit_lookup && allocate && !delete_lookup;
  assign release_commit = (commit_lookup && victim_valid && !delete_lookup) || (commit && drop) ||
      (commit && delete_fill && entry.valid);
  assign release_part = (drop || delete_fill) ? entry.part : victim_entry.part;

  // Build the new row and the S4 work
  tag_entry_t record;
  logic       unused_record;

  assign unused_record = ^{record.valid, record.tag};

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
    filled.part = s3_q.alloc_part;
    filled.tag = line_tag;
    filled.dir_mode = kls_pkg::DirOwner;
    filled.dir = dir_payload_t'(s3_q.op.core);
    if (io_write) begin
      filled.dirty = 1'b1;
      filled.stash = 1'b1;
      filled.dir_mode = kls_pkg::DirNone;
      filled.dir = '0;
    end

    way_bit = way_mask_t'(1) << entry_way;

    // A background eviction ends in an invalidating EvCommit
    // Report alloc only for a core miss, because a stash fill is counted as a stash
    if (commit && delete_fill) begin
      s4_d.row.tags[entry_way]  = '0;
      s4_d.row.fatal[entry_way] = 1'b0;
      s4_d.tag_we |= way_bit;
      s4_d.event_valid = 1'b1;
      // A background eviction of an entry isolated meanwhile ends as its deletion
      s4_d.event_deleted = !s3_q.op.background_evict || row.deleted[entry_way] ||
          (isolate && isolate_way == entry_way);
      s4_d.event_written = !s4_d.event_deleted;
      s4_d.event_way = entry_way;
      s4_d.event_old_tag = entry.tag;
    end else if (commit && fill) begin
      s4_d.row.tags[entry_way]  = filled;
      s4_d.row.fatal[entry_way] = 1'b0;
      s4_d.tag_we |= way_bit;
      s4_d.da_req = 1'b1;
      s4_d.da_we = 1'b1;
      s4_d.da_way = entry_way;
      s4_d.event_valid = 1'b1;
      s4_d.event_written = 1'b1;
      s4_d.event_alloc = !io_write;
      s4_d.event_way = entry_way;
    end

    // Write a rebuilt entry even when the pass leaves it unchanged
    if (commit && !fill && (entry_write || rebuild_write)) begin
      s4_d.row.tags[entry_way]  = entry_write ? entry_next : entry;
      s4_d.row.fatal[entry_way] = 1'b0;
      if (entry_write && write_data) begin
        s4_d.row.tags[entry_way].poison = lb_pipe_poison_i;
      end
      s4_d.tag_we |= way_bit;
      s4_d.event_valid = 1'b1;
      s4_d.event_written = 1'b1;
      s4_d.event_hit = lookup ? hit || held_fatal : s3_q.op.hit;
      s4_d.event_way = entry_way;
      s4_d.event_old_tag = entry.tag;
    end

    // Report a read served without allocation
    if (commit_lookup && no_alloc && read_op) begin
      s4_d.event_valid = 1'b1;
      s4_d.event_no_alloc = 1'b1;
      s4_d.event_part = s3_q.op.part;
    end

    // Report an I/O write that goes to memory, charged to its target partition
    if (commit && io_memory) begin
      s4_d.event_valid = 1'b1;
      s4_d.event_no_alloc = 1'b1;
      s4_d.event_part = s3_q.op.target_part;
    end

    if (touch) begin
      s4_d.row.repl = repl_next;
      s4_d.repl_we  = 1'b1;
    end

    // Rewrite the line that a hit read corrected, unless it left the way
    if (scrub && entry.valid && !isolate_retry) begin
      s4_d.row.tags[entry_way].poison = entry.poison | scrub_poison;
      s4_d.tag_we |= way_bit;
      s4_d.da_req = 1'b1;
      s4_d.da_we  = 1'b1;
      s4_d.da_way = entry_way;
    end
    s4_d.scrub = scrub;

    // Ask for the eviction of own lines outside the mask when a miss at the maximum finds none inside
    s4_d.evict = commit_lookup && no_alloc && stale != '0;
    s4_d.evict_ways = stale;

    // Set or clear the map bit, rewriting a row that cannot be corrected
    // A deletion whose first pass finds the entry already deleted writes nothing and reports
    // nothing. Its later passes find the bit that the first one set, and delete as usual.
    s4_d.maint = maint;
    s4_d.maint_held = held[s3_q.op.way];
    // The deletion of an isolated entry reports an entry left invalid, and leaves an uncorrectable
    // one to its holder's record unless it is told to discard it.
    s4_d.maint_deleted = maint && maint_op == kls_pkg::MaintDelete && s3_q.op.first &&
        !held[s3_q.op.way] && !entry.valid && row.deleted[s3_q.op.way] && !row.map_fatal &&
        !s3_q.op.isolated && !s3_q.op.discard && !isolate_retry;
    if (maint && maint_op inside {kls_pkg::MaintDelete, kls_pkg::MaintRestore} &&
        !s4_d.maint_deleted && !isolate_retry) begin
      if (maint_op == kls_pkg::MaintDelete) begin
        s4_d.row.deleted = (row.map_fatal ? '1 : row.deleted) | way_bit;
      end else begin
        s4_d.row.deleted = (row.map_fatal ? '1 : row.deleted) & ~way_bit;
      end
      s4_d.row.map_fatal = 1'b0;
    end
    s4_d.map_we |= maint && maint_op inside {kls_pkg::MaintDelete, kls_pkg::MaintRestore} &&
        !s4_d.maint_deleted && !isolate_retry;

    // Restore an entry that holds no good line as invalid with new check bits
    // A retired holder of an isolated entry still keeps its record for the deletion that rebuilds
    // and flushes the line, so the entry is left to that deletion.
    if (maint && maint_op == kls_pkg::MaintRestore && !isolate_retry && !held[s3_q.op.way] &&
        !s3_q.maint_kept && (!entry.valid || row.fatal[s3_q.op.way])) begin
      s4_d.row.tags[entry_way]  = '0;
      s4_d.row.fatal[entry_way] = 1'b0;
      s4_d.tag_we |= way_bit;
    end

    // Delete an invalid entry at once, unless a fill already holds its way
    if (maint && maint_op == kls_pkg::MaintDelete && !held[s3_q.op.way] && !entry.valid &&
        !s4_d.maint_deleted && !isolate_retry &&
        (!row.fatal[s3_q.op.way] || row.map_fatal || s3_q.op.discard)) begin
      s4_d.row.tags[entry_way]  = '0;
      s4_d.row.fatal[entry_way] = 1'b0;
      s4_d.tag_we |= way_bit;
      s4_d.event_valid = 1'b1;
      s4_d.event_deleted = 1'b1;
      s4_d.event_way = entry_way;
    end

    // Set the map bit of the isolated entry, and invalidate it when no tracker holds it
    s4_d.isolate_retry = isolate_retry;
    s4_d.map_we |= isolate;
    if (isolate) begin
      s4_d.row.deleted[isolate_way] = 1'b1;
      if (isolate_held) begin
        s4_d.isolate_mark = 1'b1;
        s4_d.isolate_way  = isolate_way;
      end else begin
        s4_d.row.tags[isolate_way] = '0;
        s4_d.row.fatal[isolate_way] = 1'b0;
        s4_d.tag_we[isolate_way] = 1'b1;
        s4_d.event_valid = 1'b1;
        s4_d.event_deleted = 1'b1;
        s4_d.event_written = 1'b0;
        s4_d.event_hit = 1'b0;
        s4_d.event_alloc = 1'b0;
        s4_d.event_no_alloc = 1'b0;
        s4_d.event_way = isolate_way;
        s4_d.event_old_tag = '0;
      end
    end

    s4_d.write = s4_d.tag_we != '0 || s4_d.repl_we || s4_d.map_we;

    // Data array access
    if (commit && !fill) begin
      if (write_data) begin
        s4_d.da_req = 1'b1;
        s4_d.da_we  = 1'b1;
        s4_d.da_way = entry_way;
      end else if (data_rsp || io_fill) begin
        s4_d.da_req = 1'b1;
        s4_d.da_way = entry_way;
      end else if (need_wb_evict) begin
        s4_d.da_req = 1'b1;
        s4_d.da_way = evict_way;
      end
    end

    // Memory read and snoops
    s4_d.mem_read = commit_lookup && ((alloc && !io_write) || (io_read && !hit));
    s4_d.forward = s3_q.forward;
    s4_d.forward_idx = s3_q.wb_idx;
    if (commit && !fill && snoop) begin
      s4_d.snoop = 1'b1;
      s4_d.snoop_op = snoop_op;
      s4_d.snoop_addr = line;
      s4_d.snoop_targets = snoop_targets;
      // Drop the owner's dirty data for an I/O write, whose pulled line replaces it
      s4_d.snoop_owner = entry.dir_mode == kls_pkg::DirOwner && !io_write;
    end else if (commit_lookup && victim_snoop) begin
      s4_d.snoop = !victim_pool;
      s4_d.snoop_op = kls_pkg::SnpInvalidate;
      s4_d.snoop_addr = {victim_entry.tag, s3_q.set};
      s4_d.snoop_targets = victim_targets;
      s4_d.snoop_owner = victim_entry.dir_mode == kls_pkg::DirOwner;
      s4_d.snoop_to_wb = need_wb_evict;
      s4_d.snoop_wb_idx = wb_alloc_idx_i;
    end

    // Pool entry of the line or of the victim
    s4_d.pool_write = commit && !fill && (pool_write || (pool_fixed && pool_used && !pool_free));
    s4_d.pool_write_index = pool_draw ? take_index_i : pool_idx_t'(entry.dir);
    s4_d.pool_write_vector = pool_write ? pool_write_vector : pool_vector;
    // A victim keeps its pool entry until the fill replaces it, as it keeps its tag entry
    s4_d.pool_free = (commit && !fill && pool_free) ||
        (commit && fill && entry.valid && entry.dir_mode == kls_pkg::DirPool);
    s4_d.pool_free_index = pool_idx_t'(entry.dir);
    s4_d.pool_free_part = entry.part;
    s4_d.victim_pool = commit_lookup && victim_pool;
    s4_d.victim_pool_index = pool_idx_t'(victim_entry.dir);
    s4_d.pool_error = commit && pool_used && (pool_fixed || pool_bad);
    s4_d.pool_error_code = pool_bad ? kls_pkg::ErrPoolFatal : kls_pkg::ErrPoolCorrected;
    s4_d.pool_error_way = entry_way;

    // Return or convert the credit of a ReadShared
    // The lookup keeps the credit only when it snoops an owner, whose completion then uses it.
    if (commit && s3_q.credit && s3_q.op.op == kls_pkg::ReqReadShared) begin
      s4_d.credit_clear  = (lookup && !snoop) || complete;
      s4_d.credit_return = (lookup && !snoop) || (complete && !pool_draw);
    end

    // S5 work
    s4_d.data_rsp = commit && !fill && data_rsp;
    s4_d.data_type = data_type;
    s4_d.from_buffer = data_from_buffer;
    s4_d.entry_poison = entry.poison;
    s4_d.comp_rsp = commit && !fill && comp_rsp;
    s4_d.comp_type = comp_type;
    s4_d.io_fill = commit && io_fill;
    s4_d.victim_wb = commit_lookup && need_wb_evict;
    s4_d.victim_wb_idx = wb_alloc_idx_i;
    s4_d.victim_poison = victim_entry.poison;

    // Ways and victims this pass holds
    s4_d.hold.valid = commit_lookup;
    s4_d.hold.tracker = s3_q.op.tracker;
    s4_d.hold.set = s3_q.set;
    s4_d.hold.hold = hit || allocate;
    s4_d.hold.way = hit ? hit_way : evict_way;
    s4_d.hold.victim = victim_valid;
    s4_d.hold.victim_addr = {victim_entry.tag, s3_q.set};
    s4_d.hold.stash = io_write && allocate;
    s4_d.hold.part = s3_q.alloc_part;

    // Tracker report
    s4_d.report.tracker = s3_q.op.tracker;
    s4_d.report.pass = s3_q.op.pass;
    s4_d.report.outcome = outcome;
    s4_d.report.sleep = sleep;
    s4_d.report.sleep_tracker = sleep_owner;
    s4_d.report.sleep_pending = pending_idx;
    s4_d.report.way = hit ? hit_way : evict_way;
    s4_d.report.hit = lookup && (hit || delete_hit);
    s4_d.report.hold = lookup && (hit || allocate);
    s4_d.report.pull = lookup && pull;
    s4_d.report.victim = victim_valid;
    s4_d.report.victim_tag = victim_entry.tag;
    s4_d.report.victim_dirty = victim_entry.dirty;
    s4_d.report.victim_wb = need_wb_evict;
    s4_d.report.victim_wb_idx = wb_alloc_idx_i;
    s4_d.report.snoop = ((lookup || complete) && snoop) || victim_snoop;
    s4_d.report.snoop_victim = victim_snoop;
    s4_d.report.mem_read = lookup && ((alloc && !io_write) || (io_read && !hit));
    s4_d.report.fill = allocate;
    s4_d.report.compack = compack || (lookup && alloc && !io_write);
    s4_d.report.miss_send = lookup && alloc && !io_write;
    s4_d.report.miss_resp = (s3_q.op.op == kls_pkg::ReqReadShared) ?
        (allocate ? kls_pkg::DataExclusive : kls_pkg::DataShared) : kls_pkg::DataUnique;
    s4_d.report.no_alloc = no_alloc && !io_write;
    s4_d.report.other_wb = need_wb_other;
    s4_d.report.other_wb_idx = wb_alloc_idx_i;
    s4_d.report.io_send = io_send || (lookup && io_read && !hit);
    s4_d.report.io_comp = io_memory;
    s4_d.report.io_redo = io_redo;
    s4_d.report.io_stash = io_stash || (fill && io_write);
    record = delete_lookup ? tags[s3_q.op.way] : s4_d.row.tags[entry_way];
    s4_d.report.line_state = '{
        dirty: record.dirty,
        stash: record.stash,
        poison: record.poison,
        part: record.part,
        dir_mode: record.dir_mode,
        dir: record.dir
    };

    // Tag and map errors of this pass
    if (s3_q.valid && !s3_q.init) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        if (s3_q.corrected[way] && !s4_d.tag_error) begin
          s4_d.tag_error = 1'b1;
          s4_d.tag_error_code = kls_pkg::ErrTagCorrected;
          s4_d.tag_error_way = way_t'(way);
        end
      end
      if (isolate) begin
        s4_d.tag_error = 1'b1;
        s4_d.tag_error_code = kls_pkg::ErrTagFatal;
        s4_d.tag_error_way = isolate_way;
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

  // Only the row, the hold and the write flag of S4 are read
  logic unused_ahead;
  assign unused_ahead = ^s4_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hits) || !s3_q.valid)
  else $error("kls_tag_decide: line %h hits more than one way", line);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_q.valid && !s3_q.init && !lookup |-> entry_select == way_mask_t'(1) << s3_q.op.way)
  else $error("kls_tag_decide: way selection %b does not match way %0d", entry_select, s3_q.op.way);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_q.valid && !s3_q.init |-> victim_entry == tags[evict_way])
  else $error("kls_tag_decide: victim entry is not the entry of way %0d", evict_way);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      delete_lookup && commit && delete_hit |-> !held[s3_q.op.way])
  else $error("kls_tag_decide: deletion of way %0d committed while the way is held", s3_q.op.way);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      delete_fill && s3_q.op.background_evict && commit && entry.valid |->
      entry.part == s3_q.alloc_part)
  else
    $error(
        "kls_tag_decide: background eviction of partition %0d invalidates a line of partition %0d",
        s3_q.alloc_part,
        entry.part
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_commit |-> !blocked[victim_way] && !held[victim_way])
  else $error("kls_tag_decide: victim way %0d is held or deleted", victim_way);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_commit |-> !row.deleted[victim_way] && !row.map_fatal)
  else $error("kls_tag_decide: deleted way %0d allocated", victim_way);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup || complete |-> !(data_rsp && comp_rsp))
  else $error("kls_tag_decide: data and dataless response for one pass");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup && snoop |-> !data_rsp && !comp_rsp && snoop_targets != '0 &&
      (!snoop_targets[s3_q.op.core] || io_write || io_read))
  else $error("kls_tag_decide: snoop of line %h with a response or a bad target", line);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit && pool_used && !held_fatal |-> s3_q.pool_known)
  else $error("kls_tag_decide: pass of line %h committed without its pool vector", line);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit && complete && s3_q.op.op == kls_pkg::ReqReadShared && s3_q.credit &&
      entry.part == s3_q.op.part |-> take_valid_i)
  else $error("kls_tag_decide: credit of tracker %0d found no pool entry", s3_q.op.tracker);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_q.valid && pool_used && s4_q.valid && s4_q.pool_write |->
      s4_q.pool_write_index != pool_idx_t'(entry.dir))
  else $error("kls_tag_decide: pool entry %0d written by S4 while S3 reads it", entry.dir);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      complete && s3_q.op.hit |-> hits[entry_way] || held_fatal)
  else $error("kls_tag_decide: completion pass misses its line %h", line);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      complete && s3_q.op.op != kls_pkg::ReqWriteBack |-> s3_q.op.hit)
  else $error("kls_tag_decide: read completion of line %h without a hit", line);

  assert property (@(posedge clk_i) disable iff (!rst_ni) data_reserve_o |-> data_avail_i)
  else $error("kls_tag_decide: hit data slot reserved while none is free");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_reserve_o |-> rsp_avail_i)
  else $error("kls_tag_decide: response slot reserved while none is free");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_alloc_valid_o |-> (wb_alloc_evict_o ? wb_avail_evict_i : wb_avail_other_i))
  else $error("kls_tag_decide: writeback entry reserved while none is free");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_q.valid && !s3_q.init |->
      (outcome == kls_core_pkg::OutSleep) == (sleep != kls_core_pkg::SlpNone))
  else $error("kls_tag_decide: sleep kind %0d with outcome %0d", sleep, outcome);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill && !isolate_retry |-> outcome == kls_core_pkg::OutCommit)
  else $error("kls_tag_decide: fill pass of tracker %0d did not commit", s3_q.op.tracker);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      isolate && isolate_held |-> held[isolate_way])
  else $error("kls_tag_decide: way %0d counted as held by a tracker only after S1", isolate_way);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      isolate_retry |-> !commit && !data_reserve_o && !rsp_reserve_o && !wb_alloc_valid_o && !take_o)
  else $error("kls_tag_decide: pass that isolates way %0d also committed", isolate_way);

  // Name the cores that an entry and its pool vector allow to hold the line
  function automatic core_vec_t named_cores(logic valid, kls_pkg::dir_mode_e mode,
                                            dir_payload_t dir, core_vec_t vector);
    core_vec_t cores;
    cores = '0;
    if (valid) begin
      case (mode)
        kls_pkg::DirOwner: cores[core_t'(dir)] = 1'b1;
        kls_pkg::DirCluster: begin
          for (int unsigned core = 0; core < Cfg.cores; core++) begin
            cores[core] = dir[core/Cfg.cluster_cores];
          end
        end
        kls_pkg::DirPool: cores = vector;
        default: cores = '0;
      endcase
    end
    return cores;
  endfunction

  // Check the directory steps of the core requests on a present line
  logic               core_pass;
  logic               after_valid;
  kls_pkg::dir_mode_e after_mode;
  dir_payload_t       after_dir;
  core_vec_t          named_before;
  core_vec_t          named_after;
  core_vec_t          requester_bit;

  assign core_pass = commit && (lookup || complete) && entry.valid &&
      (s3_q.op.op == kls_pkg::ReqReadShared || s3_q.op.op == kls_pkg::ReqReadUnique ||
       s3_q.op.op == kls_pkg::ReqCleanUnique || s3_q.op.op == kls_pkg::ReqEvict ||
       s3_q.op.op == kls_pkg::ReqWriteBack);
  assign after_valid = entry_write ? entry_next.valid : entry.valid;
  assign after_mode = entry_write ? entry_next.dir_mode : entry.dir_mode;
  assign after_dir = entry_write ? entry_next.dir : entry.dir;
  assign named_before = named_cores(entry.valid, entry.dir_mode, entry.dir, pool_vector);
  assign named_after = named_cores(
      after_valid, after_mode, after_dir, pool_write ? pool_write_vector : pool_vector
  );
  assign requester_bit = core_vec_t'(1) << s3_q.op.core;

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_pass && data_rsp && data_type == kls_pkg::DataShared |->
      (named_before & ~named_after) == '0 && (named_after & requester_bit) != '0)
  else $error("kls_tag_decide: shared data for line %h leaves a holder unnamed", line);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_pass && (data_rsp && data_type != kls_pkg::DataShared ||
                    comp_rsp && comp_type == kls_pkg::RspComp) |->
      after_mode == kls_pkg::DirOwner && core_t'(after_dir) == s3_q.op.core)
  else $error("kls_tag_decide: unique copy of line %h given without an owner pointer", line);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_pass && lookup && entry_write && after_mode == kls_pkg::DirOwner |->
      (named_before & ~requester_bit) == '0)
  else
    $error("kls_tag_decide: owner pointer for line %h written while another core holds it", line);
`endif

endmodule
