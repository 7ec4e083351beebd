// Partition state, full build
`include "kls_types.svh"

module kls_partition_full
  import kls_llc_full_pkg::*;
#(
    localparam kls_pkg::kls_cfg_t Cfg = kls_llc_full_pkg::Cfg
) (
    input logic clk_i,
    input logic rst_ni,

    input part_cfg_t part_cfg_i[Cfg.partitions],

    // Victim choice at S3, and the partition of the operation that enters S3 next
    input  logic [   kls_pkg::part_width(Cfg)-1:0]                               req_part_i,
    input  logic [   kls_pkg::part_width(Cfg)-1:0]                               next_part_i,
    input  logic [                   Cfg.ways-1:0]                               line_valid_i,
    input  logic [                   Cfg.ways-1:0][kls_pkg::part_width(Cfg)-1:0] line_part_i,
    input  logic [                   Cfg.ways-1:0]                               blocked_i,
    input  logic [Cfg.partitions*(Cfg.ways-1)-1:0]                               repl_i,
    output logic                                                                 victim_valid_o,
    output logic [    kls_pkg::way_width(Cfg)-1:0]                               victim_way_o,
    output logic [                   Cfg.ways-1:0]                               victim_onehot_o,
    output logic [                   Cfg.ways-1:0]                               stale_o,
    output logic                                                                 at_max_o,

    // Replacement update of the requesting partition
    input  logic                                   touch_valid_i,
    input  logic [    kls_pkg::way_width(Cfg)-1:0] touch_way_i,
    output logic [Cfg.partitions*(Cfg.ways-1)-1:0] repl_o,

    // Occupancy
    input  logic                                      alloc_valid_i,
    input  logic [kls_pkg::part_width(Cfg)-1:0]       alloc_part_i,
    input  logic                                      release_valid_i,
    input  logic [kls_pkg::part_width(Cfg)-1:0]       release_part_i,
    output logic [          Cfg.partitions-1:0][15:0] occupancy_o
);

  kls_partition #(
      .Cfg(Cfg),
      .part_cfg_t(part_cfg_t)
  ) u_partition (
      .*
  );

endmodule
