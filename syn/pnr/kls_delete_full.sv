// Line deletion, full build
`include "kls_types.svh"

module kls_delete_full
  import kls_llc_full_pkg::*;
#(
    localparam kls_pkg::kls_cfg_t Cfg = kls_llc_full_pkg::Cfg,
    localparam int unsigned SetWidth = kls_pkg::set_width(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Initialization sweep into S0
    output logic                init_valid_o,
    output logic [SetWidth-1:0] init_set_o,
    input  logic                init_ready_i,
    output logic                init_done_o,

    // Maintenance commands from the registers
    input  logic                       maint_valid_i,
    input  kls_pkg::maint_cmd_t        maint_cmd_i,
    output logic                       maint_ready_o,
    output logic                       maint_rsp_valid_o,
    output logic                [63:0] maint_rsp_data_o,

    // Commands to the maintenance sequencer, one at a time
    output logic                       run_valid_o,
    output kls_pkg::maint_cmd_t        run_cmd_o,
    input  logic                       run_ready_i,
    input  logic                       run_done_valid_i,
    input  logic                [63:0] run_done_data_i
);

  kls_delete #(.Cfg(Cfg)) u_delete (.*);

endmodule
