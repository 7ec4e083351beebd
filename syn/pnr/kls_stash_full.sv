// Stash decision, full build
`include "kls_types.svh"

module kls_stash_full
  import kls_llc_full_pkg::*;
#(
    localparam kls_pkg::kls_cfg_t Cfg = kls_llc_full_pkg::Cfg,
    localparam int unsigned PartWidth = kls_pkg::part_width(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Pass in S2 and the end of the initialization sweep
    input logic valid_i,
    input logic init_done_i,

    input part_cfg_t part_cfg_i[Cfg.partitions],

    // Partitions of the I/O write
    input logic [PartWidth-1:0] source_part_i,
    input logic [PartWidth-1:0] target_part_i,

    // Tag row and hit way of the line
    input logic [Cfg.ways-1:0]                line_valid_i,
    input logic [Cfg.ways-1:0]                line_stash_i,
    input logic [Cfg.ways-1:0][PartWidth-1:0] line_part_i,
    input logic [Cfg.ways-1:0]                hits_i,

    // Stash is permitted, the set has room for one more, and ways an in-place update may use
    output logic                permit_o,
    output logic                room_o,
    output logic [Cfg.ways-1:0] place_ways_o
);

  kls_stash #(
      .Cfg(Cfg),
      .part_cfg_t(part_cfg_t)
  ) u_stash (
      .*
  );

endmodule
