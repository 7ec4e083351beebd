// Maintenance sequencer, full build
`include "kls_types.svh"
`include "kls_core_types.svh"

// Pass struct and tag entry of the full build, which the slice core declares inside its body
package kls_maint_full_pkg;
  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgFull;
  `KLS_SLICE_TYPES(Cfg)
  `KLS_CORE_TYPES(Cfg)
endpackage

module kls_maint_full
  import kls_maint_full_pkg::issue_t;
  import kls_maint_full_pkg::tag_entry_t;
#(
    localparam kls_pkg::kls_cfg_t Cfg = kls_maint_full_pkg::Cfg,
    localparam int unsigned SetWidth = kls_pkg::set_width(Cfg),
    localparam int unsigned WayWidth = kls_pkg::way_width(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Register commands and their responses
    input  logic                       cmd_valid_i,
    input  kls_pkg::maint_cmd_t        cmd_i,
    output logic                       cmd_ready_o,
    output logic                       done_valid_o,
    output logic                [63:0] done_data_o,

    // Deletions of the suspect table, held there until taken
    input  logic                suspect_valid_i,
    input  logic [SetWidth-1:0] suspect_set_i,
    input  logic [WayWidth-1:0] suspect_way_i,
    output logic                suspect_ready_o,

    // Retired holders of isolated entries, and the one whose record a deletion uses
    input  logic                                   pending_valid_i,
    input  logic [kls_pkg::tracker_width(Cfg)-1:0] pending_trk_i,
    input  logic [                   SetWidth-1:0] pending_set_i,
    input  logic [                   WayWidth-1:0] pending_way_i,
    output logic                                   pending_take_o,
    output logic                                   keep_valid_o,
    output logic [kls_pkg::tracker_width(Cfg)-1:0] keep_trk_o,

    // Deletions of the suspect table, reported as they complete
    output logic                suspect_done_o,
    output logic [SetWidth-1:0] suspect_set_o,
    output logic [WayWidth-1:0] suspect_way_o,

    // Background eviction of own lines outside the mask, dropped while busy
    // The ways also come with the result of each map pass, for the partition that the pass names.
    input logic                evict_valid_i,
    input logic [SetWidth-1:0] evict_set_i,
    input logic [Cfg.ways-1:0] evict_ways_i,

    // Map pass into S0 and its view of the entry at S4
    output logic                      pass_valid_o,
    output issue_t                    pass_o,
    input  logic                      pass_ready_i,
    input  logic                      result_valid_i,
    input  tag_entry_t                result_entry_i,
    input  logic                      result_fatal_i,
    input  logic       [Cfg.ways-1:0] result_map_i,
    input  logic                      result_map_fatal_i,
    input  logic                      result_held_i,
    input  logic                      result_deleted_i,
    input  logic                      result_retry_i,

    // Tracker that holds the way of the command
    output logic [                     SetWidth-1:0] holder_set_o,
    output logic [                     WayWidth-1:0] holder_way_o,
    input  logic                                     holder_valid_i,
    input  logic [kls_pkg::line_addr_width(Cfg)-1:0] holder_addr_i,
    input  logic [     kls_pkg::part_width(Cfg)-1:0] holder_part_i,

    // Maintenance tracker
    output logic                                     admit_valid_o,
    output logic [kls_pkg::line_addr_width(Cfg)-1:0] admit_addr_o,
    output logic [                     WayWidth-1:0] admit_way_o,
    output logic [     kls_pkg::part_width(Cfg)-1:0] admit_part_o,
    output logic                                     admit_evict_o,
    input  logic                                     admit_ready_i,
    input  logic                                     flushed_i,
    input  logic                                     retired_i,

    output logic busy_o
);

  kls_maint #(
      .Cfg         (Cfg),
      .issue_port_t(issue_t),
      .entry_t     (tag_entry_t)
  ) u_maint (
      .*
  );

endmodule
