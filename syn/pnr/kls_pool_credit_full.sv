// Pool credits, full build
`include "kls_types.svh"

module kls_pool_credit_full
  import kls_llc_full_pkg::*;
#(
    localparam kls_pkg::kls_cfg_t Cfg = kls_llc_full_pkg::Cfg,
    localparam int unsigned PartWidth = kls_pkg::part_width(Cfg),
    localparam int unsigned CountWidth = 11
) (
    input logic clk_i,
    input logic rst_ni,

    // Quota of each partition, from PART_QUOTAS.POOL
    input logic [Cfg.partitions-1:0][CountWidth-1:0] quota_i,

    // Credit request at admission
    output logic [Cfg.partitions-1:0] available_o,
    input  logic                      request_i,
    input  logic [     PartWidth-1:0] request_part_i,
    output logic                      grant_o,

    // Credit and entry events
    input logic                 return_i,
    input logic [PartWidth-1:0] return_part_i,
    input logic                 convert_i,
    input logic [PartWidth-1:0] convert_part_i,
    input logic                 free_i,
    input logic [PartWidth-1:0] free_part_i,

    // Entries held, for POOL_USED
    output logic [Cfg.partitions-1:0][CountWidth-1:0] held_o
);

  kls_pool_credit #(.Cfg(Cfg)) u_pool_credit (.*);

endmodule
