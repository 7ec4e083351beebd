// Cover points of the S3 decision
`include "kls_types.svh"

module kls_cover_decide #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type part_cfg_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input part_cfg_t part_cfg_i[Cfg.partitions],

    // Pass in S3
    input logic                                                  valid_i,
    input logic                                                  lookup_i,
    input logic                                                  commit_i,
    input kls_core_pkg::outcome_e                                outcome_i,
    input kls_core_pkg::sleep_e                                  sleep_i,
    input kls_pkg::req_op_e                                      op_i,
    input logic                   [kls_pkg::part_width(Cfg)-1:0] part_i,
    input logic                   [kls_pkg::part_width(Cfg)-1:0] alloc_part_i,

    // Entry the pass works on, and its new value
    input logic                                              hit_i,
    input logic               [ kls_pkg::way_width(Cfg)-1:0] hit_way_i,
    input logic                                              entry_valid_i,
    input logic                                              entry_dirty_i,
    input logic               [kls_pkg::part_width(Cfg)-1:0] entry_part_i,
    input kls_pkg::dir_mode_e                                entry_mode_i,
    input logic                                              entry_write_i,
    input kls_pkg::dir_mode_e                                next_mode_i,
    input logic               [                Cfg.ways-1:0] deleted_i,
    input logic                                              delete_hit_i,
    input logic                                              delete_retry_i,
    input logic                                              snoop_i,
    input logic                                              maint_delete_i,
    input logic                                              way_held_i,

    // Victim of an allocating lookup
    input logic                                victim_valid_i,
    input logic                                victim_dirty_i,
    input logic [kls_pkg::part_width(Cfg)-1:0] victim_part_i,
    input logic [ kls_pkg::way_width(Cfg)-1:0] victim_way_i
);

  // Directory state that a lookup finds, a miss counting as invalid
  kls_pkg::dir_mode_e state;
  logic               found;

  assign state = (hit_i && entry_valid_i) ? entry_mode_i : kls_pkg::DirNone;
  assign found = commit_i && lookup_i;

  `define KLS_COVER(name, expr) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (expr));
  `define KLS_COVER_OP(prefix, op) \
  `KLS_COVER(prefix``_invalid, found && op_i == op && state == kls_pkg::DirNone) \
  `KLS_COVER(prefix``_owner, found && op_i == op && state == kls_pkg::DirOwner) \
  `KLS_COVER(prefix``_cluster, found && op_i == op && state == kls_pkg::DirCluster) \
  `KLS_COVER(prefix``_pool, found && op_i == op && state == kls_pkg::DirPool)

  // Opcodes against directory states
  `KLS_COVER_OP(read_shared, kls_pkg::ReqReadShared)
  `KLS_COVER_OP(read_unique, kls_pkg::ReqReadUnique)
  `KLS_COVER_OP(clean_unique, kls_pkg::ReqCleanUnique)
  `KLS_COVER_OP(write_back, kls_pkg::ReqWriteBack)
  `KLS_COVER_OP(evict, kls_pkg::ReqEvict)
  `KLS_COVER_OP(io_write, kls_pkg::ReqIoWrite)
  `KLS_COVER_OP(io_read, kls_pkg::ReqIoRead)

  // Deletions by the state of the entry in their own way
  `KLS_COVER(delete_invalid, found && delete_hit_i && state == kls_pkg::DirNone)
  `KLS_COVER(delete_owner, found && delete_hit_i && state == kls_pkg::DirOwner)
  `KLS_COVER(delete_cluster, found && delete_hit_i && state == kls_pkg::DirCluster)
  `KLS_COVER(delete_pool, found && delete_hit_i && state == kls_pkg::DirPool)

  // Sleep reasons
  logic asleep;

  assign asleep = valid_i && outcome_i == kls_core_pkg::OutSleep;

  `KLS_COVER(sleep_rsp, asleep && sleep_i == kls_core_pkg::SlpRsp)
  `KLS_COVER(sleep_data, asleep && sleep_i == kls_core_pkg::SlpData)
  `KLS_COVER(sleep_wb_evict, asleep && sleep_i == kls_core_pkg::SlpWbEvict)
  `KLS_COVER(sleep_wb_other, asleep && sleep_i == kls_core_pkg::SlpWbOther)
  `KLS_COVER(sleep_snoop, asleep && sleep_i == kls_core_pkg::SlpSnoop)
  `KLS_COVER(sleep_tracker, asleep && sleep_i == kls_core_pkg::SlpTracker)
  `KLS_COVER(sleep_pending, asleep && sleep_i == kls_core_pkg::SlpPending)
  `KLS_COVER(sleep_wb_hit, asleep && sleep_i == kls_core_pkg::SlpWbHit)
  `KLS_COVER(sleep_wb_bound, asleep && sleep_i == kls_core_pkg::SlpWbBound)

  // Sharing that falls back to the cluster vector inside the line's own partition
  logic fallback;

  assign fallback = commit_i && op_i == kls_pkg::ReqReadShared && entry_valid_i &&
      entry_mode_i == kls_pkg::DirOwner && entry_write_i && next_mode_i == kls_pkg::DirCluster &&
      entry_part_i == part_i;

  `KLS_COVER(pool_fallback, fallback)

  // Stash into a set whose target ways are all deleted
  logic stash_blocked;

  assign stash_blocked = found && op_i == kls_pkg::ReqIoWrite && !hit_i &&
      (part_cfg_i[alloc_part_i].way_mask & ~deleted_i) == '0;

  `KLS_COVER(stash_target_ways_deleted, stash_blocked)

  // Dirty lines outside a shrunk way mask
  logic dirty_hit_outside;
  logic dirty_victim_outside;

  assign dirty_hit_outside = found && hit_i && entry_valid_i && entry_dirty_i &&
      !part_cfg_i[entry_part_i].way_mask[hit_way_i];
  assign dirty_victim_outside = found && victim_valid_i && victim_dirty_i &&
      !part_cfg_i[victim_part_i].way_mask[victim_way_i];

  `KLS_COVER(dirty_hit_outside_mask, dirty_hit_outside)
  `KLS_COVER(dirty_victim_outside_mask, dirty_victim_outside)

  // Deletion of a way that another tracker holds, found by its map pass or by its lookup
  logic delete_held;

  assign delete_held = valid_i && (delete_retry_i || (maint_delete_i && way_held_i));

  `KLS_COVER(delete_held_way, delete_held)

  // Upgrades of pool lines, which the slice's cover module follows until their acks are in
  logic unique_op;
  logic upgrade_start;

  assign unique_op = op_i == kls_pkg::ReqReadUnique || op_i == kls_pkg::ReqCleanUnique;
  assign upgrade_start = found && unique_op && state == kls_pkg::DirPool && snoop_i;

  `undef KLS_COVER_OP
  `undef KLS_COVER

endmodule
