// I/O responses, full build
`include "kls_types.svh"

module kls_io_rsp_full
  import kls_llc_full_pkg::*;
#(
    localparam kls_pkg::kls_cfg_t Cfg = kls_llc_full_pkg::Cfg,
    localparam int unsigned TrackerWidth = kls_pkg::tracker_width(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Trackers with a pull, a completion or a line to send
    input  logic [Cfg.trackers-1:0]                       pull_open_i,
    input  logic [Cfg.trackers-1:0]                       comp_open_i,
    input  logic [Cfg.trackers-1:0]                       send_open_i,
    input  logic [Cfg.trackers-1:0][Cfg.txn_id_width-1:0] txn_i,
    output logic [Cfg.trackers-1:0]                       pull_mask_o,
    output logic [Cfg.trackers-1:0]                       comp_mask_o,
    output logic [Cfg.trackers-1:0]                       send_mask_o,

    // Line buffer read port
    output logic [         TrackerWidth-1:0] lb_trk_o,
    input  logic [   kls_pkg::LineWidth-1:0] lb_data_i,
    input  logic [kls_pkg::BeatsPerLine-1:0] lb_poison_i,

    // I/O response channel
    output logic    io_rsp_valid_o,
    output io_rsp_t io_rsp_o,
    input  logic    io_rsp_ready_i
);

  kls_io_rsp #(
      .Cfg     (Cfg),
      .io_rsp_t(io_rsp_t)
  ) u_io_rsp (
      .*
  );

endmodule
