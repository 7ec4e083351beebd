// Register block, full build
`include "kls_types.svh"

module kls_regs_full
  import kls_llc_full_pkg::*;
#(
    localparam kls_pkg::kls_cfg_t Cfg = kls_llc_full_pkg::Cfg,
    localparam int unsigned DropWidth = kls_pkg::ErrDropWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // APB
    input  logic        apb_psel_i,
    input  logic        apb_penable_i,
    input  logic        apb_pwrite_i,
    input  logic [15:0] apb_paddr_i,
    input  logic [31:0] apb_pwdata_i,
    input  logic [ 3:0] apb_pstrb_i,
    // Every access is served alike, whatever its protection type.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 2:0] apb_pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        apb_pready_o,
    output logic [31:0] apb_prdata_o,
    output logic        apb_pslverr_o,
    output logic        irq_o,

    // Configuration and status
    output logic                                                 enable_o,
    output part_cfg_t                                            part_cfg_o     [Cfg.partitions],
    input  logic      [Cfg.slices-1:0]                           init_done_i,
    input  logic      [Cfg.slices-1:0][Cfg.partitions-1:0][15:0] occupancy_i,
    input  logic      [Cfg.slices-1:0][Cfg.partitions-1:0][10:0] pool_used_i,
    input  logic      [Cfg.slices-1:0]                           event_valid_i,
    input  event_t    [Cfg.slices-1:0]                           event_i,
    input  logic      [Cfg.slices-1:0][     DropWidth-1:0]       error_dropped_i,

    // Maintenance
    output logic                [Cfg.slices-1:0]       maint_valid_o,
    output kls_pkg::maint_cmd_t                        maint_cmd_o,
    input  logic                [Cfg.slices-1:0]       maint_ready_i,
    input  logic                [Cfg.slices-1:0]       maint_rsp_valid_i,
    input  logic                [Cfg.slices-1:0][63:0] maint_rsp_data_i,

    // Suspect tables
    output logic [3:0] suspect_index_o,
    input logic [Cfg.slices-1:0][31:0] suspect_entry_i,
    input logic [Cfg.slices-1:0][15:0] suspect_drops_i
);

  kls_regs #(
      .Cfg(Cfg),
      .event_t(event_t),
      .part_cfg_t(part_cfg_t)
  ) u_regs (
      .*
  );

endmodule
