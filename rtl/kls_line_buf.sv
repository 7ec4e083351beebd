// Tracker line buffers
`include "kls_types.svh"

module kls_line_buf #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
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

    // I/O write beats, and array lines for I/O reads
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

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Trackers = Cfg.trackers;
  localparam int unsigned TrackerSlots = 1 << TrackerWidth;
  localparam int unsigned Beats = kls_pkg::BeatsPerLine;

  typedef logic [BeatIndexWidth-1:0] beat_index_t;
  typedef logic [Beats-1:0][kls_pkg::BeatWidth-1:0] beats_t;

  // Staged writes
  logic                                                          rbeat_valid_q;
  trk_t                                                          rbeat_trk_q;
  beat_index_t                                                   rbeat_index_q;
  beat_t                                                         rbeat_data_q;
  logic                                                          rbeat_poison_q;
  logic                                                          wdata_valid_q;
  trk_t                                                          wdata_trk_q;
  beats_t                                                        wdata_q;
  poison_t                                                       wpoison_q;
  logic                                                          ack_valid_q;
  trk_t                                                          ack_trk_q;
  beats_t                                                        ack_data_q;
  poison_t                                                       ack_poison_q;
  logic                                                          forward_valid_q;
  trk_t                                                          forward_trk_q;
  beats_t                                                        forward_data_q;
  poison_t                                                       forward_poison_q;
  logic                                                          iobeat_valid_q;
  trk_t                                                          iobeat_trk_q;
  beat_index_t                                                   iobeat_index_q;
  beat_t                                                         iobeat_data_q;
  logic                                                          iobeat_poison_q;
  logic                                                          ioline_valid_q;
  trk_t                                                          ioline_trk_q;
  beats_t                                                        ioline_data_q;
  poison_t                                                       ioline_poison_q;

  // Buffers
  logic        [Trackers-1:0][Beats-1:0][kls_pkg::BeatWidth-1:0] data_q;
  logic        [Trackers-1:0][Beats-1:0]                         poison_q;

  // Stage each source for one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rbeat_valid_q   <= 1'b0;
      wdata_valid_q   <= 1'b0;
      ack_valid_q     <= 1'b0;
      forward_valid_q <= 1'b0;
      iobeat_valid_q  <= 1'b0;
      ioline_valid_q  <= 1'b0;
    end else begin
      rbeat_valid_q   <= rbeat_valid_i;
      wdata_valid_q   <= wdata_valid_i;
      ack_valid_q     <= ack_valid_i;
      forward_valid_q <= fwd_valid_i;
      iobeat_valid_q  <= iobeat_valid_i;
      ioline_valid_q  <= ioline_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rbeat_valid_i) begin
      rbeat_trk_q    <= rbeat_trk_i;
      rbeat_index_q  <= rbeat_index_i;
      rbeat_data_q   <= rbeat_data_i;
      rbeat_poison_q <= rbeat_poison_i;
    end
    if (wdata_valid_i) begin
      wdata_trk_q <= wdata_trk_i;
      wdata_q     <= wdata_i;
      wpoison_q   <= wpoison_i;
    end
    if (ack_valid_i) begin
      ack_trk_q    <= ack_trk_i;
      ack_data_q   <= ack_data_i;
      ack_poison_q <= ack_poison_i;
    end
    if (fwd_valid_i) begin
      forward_trk_q    <= fwd_trk_i;
      forward_data_q   <= fwd_data_i;
      forward_poison_q <= fwd_poison_i;
    end
    if (iobeat_valid_i) begin
      iobeat_trk_q    <= iobeat_trk_i;
      iobeat_index_q  <= iobeat_index_i;
      iobeat_data_q   <= iobeat_data_i;
      iobeat_poison_q <= iobeat_poison_i;
    end
    if (ioline_valid_i) begin
      ioline_trk_q    <= ioline_trk_i;
      ioline_data_q   <= ioline_data_i;
      ioline_poison_q <= ioline_poison_i;
    end
  end

  // Write staged data beat by beat
  // Ack data overrides pulled data, which overrides a memory beat, when they meet on one line. A
  // forwarded line replaces a memory read, so it never meets a memory beat or ack data. An I/O
  // write takes its beats before its lookup and an I/O read its array line after it, so neither
  // meets another write of its tracker.
  always_ff @(posedge clk_i) begin
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      for (int unsigned beat = 0; beat < Beats; beat++) begin
        if (ack_valid_q && ack_trk_q == trk_t'(tracker)) begin
          data_q[tracker][beat]   <= ack_data_q[beat];
          poison_q[tracker][beat] <= ack_poison_q[beat];
        end else if (wdata_valid_q && wdata_trk_q == trk_t'(tracker)) begin
          data_q[tracker][beat]   <= wdata_q[beat];
          poison_q[tracker][beat] <= wpoison_q[beat];
        end else if (forward_valid_q && forward_trk_q == trk_t'(tracker)) begin
          data_q[tracker][beat]   <= forward_data_q[beat];
          poison_q[tracker][beat] <= forward_poison_q[beat];
        end else if (rbeat_valid_q && rbeat_trk_q == trk_t'(tracker) &&
                     rbeat_index_q == beat_index_t'(beat)) begin
          data_q[tracker][beat]   <= rbeat_data_q;
          poison_q[tracker][beat] <= rbeat_poison_q;
        end else if (ioline_valid_q && ioline_trk_q == trk_t'(tracker)) begin
          data_q[tracker][beat]   <= ioline_data_q[beat];
          poison_q[tracker][beat] <= ioline_poison_q[beat];
        end else if (iobeat_valid_q && iobeat_trk_q == trk_t'(tracker) &&
                     iobeat_index_q == beat_index_t'(beat)) begin
          data_q[tracker][beat]   <= iobeat_data_q;
          poison_q[tracker][beat] <= iobeat_poison_q;
        end
      end
    end
  end

  // Read ports
  // The read view is padded to a power of two with zeros, so an index past the last tracker
  // reads a defined value in every tool.
  logic [TrackerSlots-1:0][Beats-1:0][kls_pkg::BeatWidth-1:0] data_view;
  logic [TrackerSlots-1:0][Beats-1:0]                         poison_view;

  for (genvar slot = 0; slot < TrackerSlots; slot++) begin : gen_view
    if (slot < Trackers) begin : gen_used
      assign data_view[slot]   = data_q[slot];
      assign poison_view[slot] = poison_q[slot];
    end else begin : gen_padding
      assign data_view[slot]   = '0;
      assign poison_view[slot] = '0;
    end
  end

  assign pipe_data_o   = data_view[pipe_trk_i];
  assign pipe_poison_o = poison_view[pipe_trk_i];
  assign out_data_o    = data_view[out_trk_i];
  assign out_poison_o  = poison_view[out_trk_i];
  assign wb_data_o     = data_view[wb_trk_i];
  assign wb_poison_o   = poison_view[wb_trk_i];
  assign io_data_o     = data_view[io_trk_i];
  assign io_poison_o   = poison_view[io_trk_i];

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {rbeat_valid_i, wdata_valid_i, ack_valid_i, fwd_valid_i, iobeat_valid_i, ioline_valid_i}
  ))
  else $error("kls_line_buf: unknown write valid");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rbeat_valid_i |-> 32'(rbeat_trk_i) < Trackers && !$isunknown(
      rbeat_index_i
  ))
  else $error("kls_line_buf: memory beat for tracker %0d", rbeat_trk_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wdata_valid_i |-> 32'(wdata_trk_i) < Trackers)
  else $error("kls_line_buf: write data for tracker %0d", wdata_trk_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_valid_i |-> 32'(ack_trk_i) < Trackers)
  else $error("kls_line_buf: ack data for tracker %0d", ack_trk_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_valid_i |-> 32'(fwd_trk_i) < Trackers)
  else $error("kls_line_buf: forwarded line for tracker %0d", fwd_trk_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   forward_valid_q |-> !(rbeat_valid_q && rbeat_trk_q == forward_trk_q) &&
                   !(wdata_valid_q && wdata_trk_q == forward_trk_q) &&
                   !(ack_valid_q && ack_trk_q == forward_trk_q))
  else $error("kls_line_buf: forwarded line meets another write of tracker %0d", forward_trk_q);
`endif

endmodule
