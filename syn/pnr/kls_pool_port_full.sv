// Sharer pool access, full build
`include "kls_types.svh"

// Tag entry of the full build, which the slice units declare inside their bodies
package kls_pool_port_full_pkg;
  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgFull;
  `KLS_SLICE_TYPES(Cfg)
endpackage

module kls_pool_port_full
  import kls_pool_port_full_pkg::tag_entry_t;
#(
    localparam kls_pkg::kls_cfg_t Cfg = kls_pool_port_full_pkg::Cfg,
    localparam int unsigned IndexWidth = kls_pkg::pool_index_width(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // S1 lookup of the raw row
    input logic                                     s1_valid_i,
    input logic       [kls_pkg::tag_width(Cfg)-1:0] s1_tag_i,
    input tag_entry_t [               Cfg.ways-1:0] s1_raw_i,

    // S2 source of the vector
    input  logic                  s2_pool_i,
    input  logic [IndexWidth-1:0] s2_index_i,
    output logic                  s2_known_o,
    output logic                  s2_from_ram_o,
    output logic [ Cfg.cores-1:0] s2_vector_o,

    // Vector read
    output logic [Cfg.cores-1:0] read_vector_o,
    output logic                 read_corrected_o,
    output logic                 read_uncorrectable_o,

    // Free list at the S3 commit
    output logic                  take_valid_o,
    output logic [IndexWidth-1:0] take_index_o,
    input  logic                  take_i,

    // S4 write, free and victim read
    input logic                  write_i,
    input logic [IndexWidth-1:0] write_index_i,
    input logic [ Cfg.cores-1:0] write_vector_i,
    input logic                  free_i,
    input logic [IndexWidth-1:0] free_index_i,
    input logic                  victim_read_i,
    input logic [IndexWidth-1:0] victim_index_i
);

  kls_pool_port #(
      .Cfg(Cfg),
      .entry_t(tag_entry_t)
  ) u_pool_port (
      .*
  );

endmodule
