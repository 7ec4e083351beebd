// I/O write-data stager, full build
`include "kls_types.svh"

module kls_io_wdata_full
  import kls_llc_full_pkg::*;
#(
    localparam kls_pkg::kls_cfg_t Cfg = kls_llc_full_pkg::Cfg,
    localparam int unsigned TrackerWidth = kls_pkg::tracker_width(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // I/O write data channel
    input  logic      io_wdata_valid_i,
    input  io_wdata_t io_wdata_i,
    output logic      io_wdata_ready_o,

    // Trackers waiting for I/O beats, and the ones whose line is complete
    input  logic [Cfg.trackers-1:0] open_i,
    output logic [Cfg.trackers-1:0] done_mask_o,

    // Beat write into the line buffer
    output logic                          lb_valid_o,
    output logic [      TrackerWidth-1:0] lb_trk_o,
    output logic [                   1:0] lb_index_o,
    output logic [kls_pkg::BeatWidth-1:0] lb_data_o,
    output logic                          lb_poison_o,

    // Errors
    output logic          error_valid_o,
    output kls_pkg::err_e error_o
);

  kls_io_wdata #(
      .Cfg       (Cfg),
      .io_wdata_t(io_wdata_t)
  ) u_io_wdata (
      .*
  );

endmodule
