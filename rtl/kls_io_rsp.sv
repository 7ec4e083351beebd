// I/O responses
`include "kls_types.svh"

module kls_io_rsp #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type io_rsp_t = logic,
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

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Trackers = Cfg.trackers;

  function automatic logic [TrackerWidth:0] first_set(trk_vec_t vector);
    logic [TrackerWidth:0] result;
    result = '0;
    for (int index = int'(Trackers) - 1; index >= 0; index--) begin
      if (vector[index]) begin
        result = {1'b1, trk_t'(index)};
      end
    end
    return result;
  endfunction

  // Message in flight
  logic                              busy_q;
  kls_pkg::io_rsp_e                  kind_q;
  trk_t                              trk_q;
  txn_t                              txn_q;
  logic             [           1:0] beat_q;
  logic                              turn_q;

  // Pick the next message
  // Line beats go first, and pulls and completions take turns, so no kind waits forever.
  logic             [TrackerWidth:0] send_pick;
  logic             [TrackerWidth:0] comp_pick;
  logic             [TrackerWidth:0] pull_pick;
  logic                              pick_valid;
  kls_pkg::io_rsp_e                  pick_kind;
  trk_t                              pick_trk;

  assign send_pick = first_set(send_open_i);
  assign comp_pick = first_set(comp_open_i);
  assign pull_pick = first_set(pull_open_i);

  always_comb begin
    pick_valid = 1'b1;
    pick_kind  = kls_pkg::IoRspData;
    pick_trk   = send_pick[TrackerWidth-1:0];
    if (send_pick[TrackerWidth] && !turn_q) begin
      pick_kind = kls_pkg::IoRspData;
      pick_trk  = send_pick[TrackerWidth-1:0];
    end else if (comp_pick[TrackerWidth] && (!pull_pick[TrackerWidth] || turn_q)) begin
      pick_kind = kls_pkg::IoRspComp;
      pick_trk  = comp_pick[TrackerWidth-1:0];
    end else if (pull_pick[TrackerWidth]) begin
      pick_kind = kls_pkg::IoRspPull;
      pick_trk  = pull_pick[TrackerWidth-1:0];
    end else if (send_pick[TrackerWidth]) begin
      pick_kind = kls_pkg::IoRspData;
      pick_trk  = send_pick[TrackerWidth-1:0];
    end else begin
      pick_valid = 1'b0;
    end
  end

  // Send the message, four beats for a line
  logic transfer;
  logic last;

  assign transfer = busy_q && io_rsp_ready_i;
  assign last = kind_q != kls_pkg::IoRspData || beat_q == 2'd3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      kind_q <= kls_pkg::IoRspPull;
      trk_q  <= '0;
      txn_q  <= '0;
      beat_q <= '0;
      turn_q <= 1'b0;
    end else if (!busy_q) begin
      if (pick_valid) begin
        busy_q <= 1'b1;
        kind_q <= pick_kind;
        trk_q  <= pick_trk;
        txn_q  <= txn_i[pick_trk];
        beat_q <= '0;
        turn_q <= !turn_q;
      end
    end else if (transfer) begin
      beat_q <= beat_q + 2'd1;
      if (last) begin
        busy_q <= 1'b0;
      end
    end
  end

  // Release the tracker after the last transfer of its message
  always_comb begin
    pull_mask_o = '0;
    comp_mask_o = '0;
    send_mask_o = '0;
    if (transfer && last) begin
      case (kind_q)
        kls_pkg::IoRspPull: pull_mask_o[trk_q] = 1'b1;
        kls_pkg::IoRspComp: comp_mask_o[trk_q] = 1'b1;
        default: send_mask_o[trk_q] = 1'b1;
      endcase
    end
  end

  // Drive the channel
  // The line stays in the tracker's buffer until its last beat leaves, so each beat is read there.
  assign lb_trk_o = trk_q;

  always_comb begin
    io_rsp_o = '0;
    io_rsp_o.rsp = kind_q;
    io_rsp_o.tracker = trk_q;
    io_rsp_o.txn_id = txn_q;
    if (kind_q == kls_pkg::IoRspData) begin
      io_rsp_o.beat   = beat_q;
      io_rsp_o.data   = lb_data_i[beat_q*kls_pkg::BeatWidth+:kls_pkg::BeatWidth];
      io_rsp_o.poison = lb_poison_i[beat_q];
      io_rsp_o.last   = beat_q == 2'd3;
    end
  end

  assign io_rsp_valid_o = busy_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(io_rsp_ready_i))
  else $error("kls_io_rsp: unknown response ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q |-> (kind_q == kls_pkg::IoRspData ? send_open_i[trk_q] :
                  kind_q == kls_pkg::IoRspComp ? comp_open_i[trk_q] : pull_open_i[trk_q]))
  else $error("kls_io_rsp: tracker %0d withdrew its message", trk_q);
`endif

endmodule
