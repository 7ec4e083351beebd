// Directory decision, full build
`include "kls_types.svh"

// Tag entry of the full build, which the slice units declare inside their bodies
package kls_dir_decide_full_pkg;
  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgFull;
  `KLS_SLICE_TYPES(Cfg)
endpackage

module kls_dir_decide_full
  import kls_dir_decide_full_pkg::tag_entry_t;
#(
    localparam kls_pkg::kls_cfg_t Cfg = kls_dir_decide_full_pkg::Cfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Pass in S3 and the end of the initialization sweep
    input logic valid_i,
    input logic init_done_i,

    input kls_pkg::pass_e                                  pass_i,
    input kls_pkg::req_op_e                                op_i,
    input logic             [kls_pkg::core_width(Cfg)-1:0] core_i,
    input logic                                            hit_i,
    input tag_entry_t                                      entry_i,
    input logic                                            ack_data_i,
    input tag_entry_t       [                Cfg.ways-1:0] lines_i,
    input logic             [                Cfg.ways-1:0] victim_select_i,

    // Sharer pool vector of the entry, every core when uncorrectable
    input logic [                     Cfg.cores-1:0] pool_vector_i,
    input logic                                      pool_good_i,
    input logic                                      pool_draw_i,
    input logic [kls_pkg::pool_index_width(Cfg)-1:0] pool_take_index_i,

    // Responses
    output logic                data_rsp_o,
    output kls_pkg::core_data_e data_type_o,
    output logic                data_from_buffer_o,
    output logic                comp_rsp_o,
    output kls_pkg::core_rsp_e  comp_type_o,
    output logic                compack_o,

    // Entry update of the hit way
    output logic entry_write_o,
    output tag_entry_t entry_o,
    output logic write_data_o,

    // Pool entry of the hit way
    output logic                 pool_write_o,
    output logic [Cfg.cores-1:0] pool_write_vector_o,
    output logic                 pool_free_o,

    // Pull of WriteBack data after the lookup
    output logic pull_o,

    // Snoop of the requested line
    output logic                             snoop_o,
    output kls_pkg::snp_op_e                 snoop_op_o,
    output logic             [Cfg.cores-1:0] snoop_targets_o,

    // Stash decision of an I/O write, made in the target partition
    input logic stash_place_i,
    input logic stash_alloc_i,
    input logic hint_i,

    // I/O requests: drop the line, stash it, send it to the I/O channel, look up again
    output logic drop_o,
    output logic io_stash_o,
    output logic io_send_o,
    output logic io_redo_o,

    // Allocation on a read miss
    output logic                 alloc_o,
    output logic [Cfg.cores-1:0] victim_targets_o,
    output logic                 victim_held_o,
    output logic                 victim_wb_o
);

  kls_dir_decide #(
      .Cfg(Cfg),
      .entry_t(tag_entry_t)
  ) u_dir_decide (
      .*
  );

endmodule
