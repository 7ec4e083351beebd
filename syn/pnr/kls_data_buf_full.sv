// Slice data buffer, full build
`include "kls_types.svh"

module kls_data_buf_full #(
    localparam kls_pkg::kls_cfg_t Cfg = kls_llc_full_pkg::Cfg,
    localparam int unsigned Slots = Cfg.trackers + Cfg.wb_entries,
    localparam int unsigned SlotWidth = kls_pkg::clog2_min1(Slots),
    localparam int unsigned Beats = kls_pkg::BeatsPerLine,
    localparam int unsigned BeatIndexWidth = $clog2(kls_pkg::BeatsPerLine)
) (
    input logic clk_i,
    input logic rst_ni,

    // Memory read beats, one queue per bank
    input  logic                          rbeat_valid_i,
    input  logic [         SlotWidth-1:0] rbeat_slot_i,
    input  logic [    BeatIndexWidth-1:0] rbeat_index_i,
    input  logic [kls_pkg::BeatWidth-1:0] rbeat_data_i,
    input  logic                          rbeat_poison_i,
    output logic [             Beats-1:0] rbeat_ready_o,

    // I/O write beats, one queue per bank
    input  logic                          iobeat_valid_i,
    input  logic [         SlotWidth-1:0] iobeat_slot_i,
    input  logic [    BeatIndexWidth-1:0] iobeat_index_i,
    input  logic [kls_pkg::BeatWidth-1:0] iobeat_data_i,
    input  logic                          iobeat_poison_i,
    output logic [             Beats-1:0] iobeat_ready_o,

    // Pulled core lines through the skid register
    input  logic                          cline_valid_i,
    input  logic [         SlotWidth-1:0] cline_slot_i,
    input  logic [kls_pkg::LineWidth-1:0] cline_data_i,
    input  logic [             Beats-1:0] cline_poison_i,
    output logic                          cline_ready_o,

    // Line queue reservations
    output logic       line_avail_o,
    output logic       line_avail2_o,
    input  logic [1:0] line_reserve_i,
    input  logic       line_release_i,

    // Line queue writes, S5 lines ahead of ack lines
    input logic                          pline_valid_i,
    input logic [         SlotWidth-1:0] pline_slot_i,
    input logic [kls_pkg::LineWidth-1:0] pline_data_i,
    input logic [             Beats-1:0] pline_poison_i,
    input logic                          fline_valid_i,
    input logic [         SlotWidth-1:0] fline_slot_i,
    input logic [kls_pkg::LineWidth-1:0] fline_data_i,
    input logic [             Beats-1:0] fline_poison_i,
    input logic                          aline_valid_i,
    input logic [         SlotWidth-1:0] aline_slot_i,
    input logic [kls_pkg::LineWidth-1:0] aline_data_i,
    input logic [             Beats-1:0] aline_poison_i,

    // Slots with writes still on their way to the banks
    output logic [Slots-1:0] slot_busy_o,

    // Whole-line read at S3, data at S4
    input  logic                          pipe_rd_valid_i,
    input  logic [         SlotWidth-1:0] pipe_rd_slot_i,
    output logic [             Beats-1:0] pipe_rd_stored_o,
    output logic [kls_pkg::LineWidth-1:0] pipe_rd_data_o,
    output logic [             Beats-1:0] pipe_rd_poison_o,
    input  logic                          pipe_rd_used_i,

    // Core data reader, a whole line
    input  logic                          core_rd_valid_i,
    input  logic [         SlotWidth-1:0] core_rd_slot_i,
    output logic                          core_rd_ready_o,
    output logic                          core_out_valid_o,
    output logic [kls_pkg::LineWidth-1:0] core_out_data_o,
    output logic [             Beats-1:0] core_out_poison_o,
    input  logic                          core_out_ready_i,

    // AXI W reader, beats in order
    input  logic                          w_rd_valid_i,
    input  logic [         SlotWidth-1:0] w_rd_slot_i,
    output logic                          w_rd_ready_o,
    output logic                          w_out_valid_o,
    output logic [kls_pkg::BeatWidth-1:0] w_out_data_o,
    output logic                          w_out_poison_o,
    output logic                          w_out_last_o,
    input  logic                          w_out_ready_i,

    // I/O read data reader, beats in order
    input  logic                          io_rd_valid_i,
    input  logic [         SlotWidth-1:0] io_rd_slot_i,
    output logic                          io_rd_ready_o,
    output logic                          io_out_valid_o,
    output logic [kls_pkg::BeatWidth-1:0] io_out_data_o,
    output logic [    BeatIndexWidth-1:0] io_out_index_o,
    output logic                          io_out_poison_o,
    output logic                          io_out_last_o,
    input  logic                          io_out_ready_i,

    // ECC error reports
    output logic                 error_valid_o,
    output logic                 error_uncorrectable_o,
    output logic [SlotWidth-1:0] error_slot_o,
    output logic [          1:0] error_reader_o
);

  kls_data_buf #(.Cfg(Cfg)) u_data_buf (.*);

endmodule
