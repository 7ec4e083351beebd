// I/O write-data stager
`include "kls_types.svh"

module kls_io_wdata #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type io_wdata_t = logic,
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

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Trackers = Cfg.trackers;
  localparam int unsigned TrackerSlots = 1 << TrackerWidth;
  localparam int unsigned Beats = kls_pkg::BeatsPerLine;

  typedef logic [1:0] beat_index_t;

  beat_index_t [Trackers-1:0] count_q;
  logic error_q;

  // Check the beat against the trackers that wait for one
  // A beat for a tracker that waits for none is dropped. A beat goes to the place that the
  // tracker's count gives, and is poisoned there when its own index or last bit disagrees.
  logic [TrackerSlots-1:0] open_view;
  beat_index_t [TrackerSlots-1:0] count_view;
  trk_t tracker;
  beat_index_t place;
  logic misplaced;
  logic accept;
  logic complete;

  for (genvar slot = 0; slot < TrackerSlots; slot++) begin : gen_view
    if (slot < Trackers) begin : gen_used
      assign open_view[slot]  = open_i[slot];
      assign count_view[slot] = count_q[slot];
    end else begin : gen_padding
      assign open_view[slot]  = 1'b0;
      assign count_view[slot] = '0;
    end
  end

  assign tracker = io_wdata_i.tracker;
  assign place = count_view[tracker];
  assign misplaced = io_wdata_i.beat != place || io_wdata_i.last != (place == beat_index_t'(Beats - 1));
  assign accept = io_wdata_valid_i && open_view[tracker];
  assign complete = accept && place == beat_index_t'(Beats - 1);

  // Count the beats of each line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      error_q <= 1'b0;
    end else begin
      if (accept) begin
        count_q[tracker] <= place + 2'd1;
      end
      error_q <= io_wdata_valid_i && (!accept || misplaced);
    end
  end

  // Drive the outputs
  always_comb begin
    done_mask_o = '0;
    if (complete) begin
      done_mask_o[tracker] = 1'b1;
    end
  end

  assign io_wdata_ready_o = 1'b1;
  assign lb_valid_o = accept;
  assign lb_trk_o = tracker;
  assign lb_index_o = place;
  assign lb_data_o = io_wdata_i.data;
  assign lb_poison_o = io_wdata_i.poison || misplaced;
  assign error_valid_o = error_q;
  assign error_o = error_q ? kls_pkg::ErrBadWriteData : kls_pkg::ErrNone;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(io_wdata_valid_i))
  else $error("kls_io_wdata: unknown write data valid");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(done_mask_o))
  else $error("kls_io_wdata: more than one line completed");

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned index = 0; index < Trackers; index++) begin
        assert (open_i[index] || count_q[index] == '0)
        else $error("kls_io_wdata: tracker %0d holds beats but waits for none", index);
      end
    end
  end
`endif

endmodule
