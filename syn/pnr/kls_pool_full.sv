// Sharer pool, full build
`include "kls_types.svh"

module kls_pool_full
  import kls_llc_full_pkg::*;
#(
    localparam kls_pkg::kls_cfg_t Cfg = kls_llc_full_pkg::Cfg,
    localparam int unsigned IndexWidth = kls_pkg::pool_index_width(Cfg),
    localparam int unsigned CountWidth = $clog2(Cfg.pool_entries + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Vector read, answered two cycles later
    input  logic                  read_i,
    input  logic [IndexWidth-1:0] read_index_i,
    output logic                  read_valid_o,
    output logic [ Cfg.cores-1:0] read_vector_o,
    output logic                  read_corrected_o,
    output logic                  read_uncorrectable_o,

    // Whole-entry write at S4
    input logic                  write_i,
    input logic [IndexWidth-1:0] write_index_i,
    input logic [ Cfg.cores-1:0] write_vector_i,

    // Free list, changed at the S3 commit
    output logic                  take_valid_o,
    output logic [IndexWidth-1:0] take_index_o,
    input  logic                  take_i,
    input  logic                  free_i,
    input  logic [IndexWidth-1:0] free_index_i,
    output logic [CountWidth-1:0] free_count_o
);

  kls_pool #(.Cfg(Cfg)) u_pool (.*);

endmodule
