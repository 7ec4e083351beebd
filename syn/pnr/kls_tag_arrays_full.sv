// Tag arrays, full build
`include "kls_types.svh"
`include "kls_core_types.svh"

// Row and entry types of the full build, which the tag pipeline declares inside its body
package kls_tag_arrays_full_pkg;
  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgFull;
  `KLS_SLICE_TYPES(Cfg)
  `KLS_CORE_TYPES(Cfg)
endpackage

module kls_tag_arrays_full
  import kls_tag_arrays_full_pkg::set_row_t;
  import kls_tag_arrays_full_pkg::tag_entry_t;
#(
    localparam kls_pkg::kls_cfg_t Cfg = kls_tag_arrays_full_pkg::Cfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Read at S0
    input logic                               read_i,
    input logic [kls_pkg::set_width(Cfg)-1:0] read_set_i,

    // Raw entries at S1, before their check
    output tag_entry_t [Cfg.ways-1:0] raw_o,

    // Decoded row at S2
    input  logic                    s1_valid_i,
    output set_row_t                row_o,
    output logic     [Cfg.ways-1:0] tag_corrected_o,
    output logic                    map_corrected_o,

    // Write at S4
    input logic                                         write_set_valid_i,
    input logic       [    kls_pkg::set_width(Cfg)-1:0] write_set_i,
    input logic       [                   Cfg.ways-1:0] tag_we_i,
    input tag_entry_t [                   Cfg.ways-1:0] tags_i,
    input logic                                         repl_we_i,
    input logic       [Cfg.partitions*(Cfg.ways-1)-1:0] repl_i,
    input logic                                         map_we_i,
    input logic       [                   Cfg.ways-1:0] map_i
);

  kls_tag_arrays #(
      .Cfg    (Cfg),
      .row_t  (set_row_t),
      .entry_t(tag_entry_t)
  ) u_tag_arrays (
      .*
  );

endmodule
