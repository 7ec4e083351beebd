// Tracker line buffers, full build
`include "kls_types.svh"

module kls_line_buf_full
  import kls_llc_full_pkg::*;
#(
    localparam kls_pkg::kls_cfg_t Cfg = kls_llc_full_pkg::Cfg,
    localparam int unsigned TrackerWidth = kls_pkg::tracker_width(Cfg),
    localparam int unsigned BeatIndexWidth = $clog2(kls_pkg::BeatsPerLine)
) (
    input logic clk_i,
    input logic rst_ni,

    // Memory read beats
    input logic                          rbeat_valid_i,
    input logic [      TrackerWidth-1:0] rbeat_trk_i,
    input logic [    BeatIndexWidth-1:0] rbeat_index_i,
    input logic [kls_pkg::BeatWidth-1:0] rbeat_data_i,
    input logic                          rbeat_poison_i,

    // Pulled write data
    input logic                             wdata_valid_i,
    input logic [         TrackerWidth-1:0] wdata_trk_i,
    input logic [   kls_pkg::LineWidth-1:0] wdata_i,
    input logic [kls_pkg::BeatsPerLine-1:0] wpoison_i,

    // Snoop-ack and CompAckData data
    input logic                             ack_valid_i,
    input logic [         TrackerWidth-1:0] ack_trk_i,
    input logic [   kls_pkg::LineWidth-1:0] ack_data_i,
    input logic [kls_pkg::BeatsPerLine-1:0] ack_poison_i,

    // Lines forwarded from writeback entries
    input logic                             fwd_valid_i,
    input logic [         TrackerWidth-1:0] fwd_trk_i,
    input logic [   kls_pkg::LineWidth-1:0] fwd_data_i,
    input logic [kls_pkg::BeatsPerLine-1:0] fwd_poison_i,

    // I/O write beats and array lines
    input logic                             iobeat_valid_i,
    input logic [         TrackerWidth-1:0] iobeat_trk_i,
    input logic [       BeatIndexWidth-1:0] iobeat_index_i,
    input logic [   kls_pkg::BeatWidth-1:0] iobeat_data_i,
    input logic                             iobeat_poison_i,
    input logic                             ioline_valid_i,
    input logic [         TrackerWidth-1:0] ioline_trk_i,
    input logic [   kls_pkg::LineWidth-1:0] ioline_data_i,
    input logic [kls_pkg::BeatsPerLine-1:0] ioline_poison_i,

    // Read ports
    input  logic [         TrackerWidth-1:0] pipe_trk_i,
    output logic [   kls_pkg::LineWidth-1:0] pipe_data_o,
    output logic [kls_pkg::BeatsPerLine-1:0] pipe_poison_o,
    input  logic [         TrackerWidth-1:0] out_trk_i,
    output logic [   kls_pkg::LineWidth-1:0] out_data_o,
    output logic [kls_pkg::BeatsPerLine-1:0] out_poison_o,
    input  logic [         TrackerWidth-1:0] wb_trk_i,
    output logic [   kls_pkg::LineWidth-1:0] wb_data_o,
    output logic [kls_pkg::BeatsPerLine-1:0] wb_poison_o,
    input  logic [         TrackerWidth-1:0] io_trk_i,
    output logic [   kls_pkg::LineWidth-1:0] io_data_o,
    output logic [kls_pkg::BeatsPerLine-1:0] io_poison_o
);

  kls_line_buf #(.Cfg(Cfg)) u_line_buf (.*);

endmodule
