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

  // Message in flight
  logic                   busy_q;
  kls_pkg::io_rsp_e       kind_q;
  trk_t                   trk_q;
  txn_t                   txn_q;
  logic             [1:0] beat_q;
  trk_vec_t               after_q;

  // Send the message, four beats for a line
  logic                   transfer;
  logic                   last;
  logic                   load;

  assign transfer = busy_q && io_rsp_ready_i;
  assign last = kind_q != kls_pkg::IoRspData || beat_q == 2'd3;
  assign load = !busy_q || (transfer && last);

  // Pick the next tracker in rotating order
  // The tracker of the message in flight still offers it in its last cycle, so it is left out.
  trk_vec_t open;
  trk_vec_t candidates;
  logic     later_found;
  trk_vec_t later_onehot;
  trk_t     later_trk;
  logic     any_found;
  trk_vec_t any_onehot;
  trk_t     any_trk;
  logic     pick_valid;
  trk_vec_t pick_onehot;
  trk_t     pick_trk;

  assign open = pull_open_i | comp_open_i | send_open_i;
  assign candidates = busy_q ? (open & ~(trk_vec_t'(1) << trk_q)) : open;

  kls_first_set #(
      .Width(Trackers)
  ) u_later (
      .vector_i(candidates & after_q),
      .found_o (later_found),
      .onehot_o(later_onehot),
      .index_o (later_trk)
  );

  kls_first_set #(
      .Width(Trackers)
  ) u_any (
      .vector_i(candidates),
      .found_o (any_found),
      .onehot_o(any_onehot),
      .index_o (any_trk)
  );

  assign pick_valid  = any_found;
  assign pick_onehot = later_found ? later_onehot : any_onehot;
  assign pick_trk    = later_found ? later_trk : any_trk;

  // Mark the trackers above each possible pick
  // The bits above the lowest set bit are a prefix OR of the candidates, built beside the
  // encoders, so the rotating pointer does not wait for the pick.
  trk_vec_t later_above;
  trk_vec_t any_above;

  always_comb begin
    trk_vec_t later_seen;
    trk_vec_t any_seen;
    later_seen = candidates & after_q;
    any_seen   = candidates;
    for (int shift = 1; shift < Trackers; shift = shift * 2) begin
      later_seen = later_seen | (later_seen << shift);
      any_seen   = any_seen | (any_seen << shift);
    end
    later_above = later_seen << 1;
    any_above   = any_seen << 1;
  end

  // Take the kind from the picked tracker
  // A tracker offers one message at a time, and the order below only settles an overlap.
  kls_pkg::io_rsp_e pick_kind;

  always_comb begin
    if ((pull_open_i & pick_onehot) != '0) begin
      pick_kind = kls_pkg::IoRspPull;
    end else if ((comp_open_i & pick_onehot) != '0) begin
      pick_kind = kls_pkg::IoRspComp;
    end else begin
      pick_kind = kls_pkg::IoRspData;
    end
  end

  // Load the next message with the last transfer of the one before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      kind_q  <= kls_pkg::IoRspPull;
      trk_q   <= '0;
      txn_q   <= '0;
      beat_q  <= '0;
      after_q <= '0;
    end else if (load) begin
      busy_q <= pick_valid;
      if (pick_valid) begin
        kind_q  <= pick_kind;
        trk_q   <= pick_trk;
        txn_q   <= picked_txn(txn_i, pick_onehot);
        beat_q  <= '0;
        after_q <= later_found ? later_above : any_above;
      end
    end else if (transfer) begin
      beat_q <= beat_q + 2'd1;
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

  // Read the picked tracker's transaction id through the one-hot pick
  // An index of six bits could name a tracker past the last one, which leaves the read undefined.
  function automatic txn_t picked_txn(logic [Trackers-1:0][Cfg.txn_id_width-1:0] txns,
                                      trk_vec_t onehot);
    txn_t txn;
    txn = '0;
    for (int unsigned index = 0; index < Trackers; index++) begin
      txn |= txns[index] & {Cfg.txn_id_width{onehot[index]}};
    end
    return txn;
  endfunction

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(io_rsp_ready_i))
  else $error("kls_io_rsp: unknown response ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q |-> (kind_q == kls_pkg::IoRspData ? send_open_i[trk_q] :
                  kind_q == kls_pkg::IoRspComp ? comp_open_i[trk_q] : pull_open_i[trk_q]))
  else $error("kls_io_rsp: tracker %0d withdrew its message", trk_q);

  logic stall;
  assign stall = busy_q && !io_rsp_ready_i;

  assert property (@(posedge clk_i) disable iff (!rst_ni) stall |=> busy_q)
  else $error("kls_io_rsp: valid withdrawn before its transfer");
  assert property (@(posedge clk_i) disable iff (!rst_ni) stall |=> $stable(io_rsp_o))
  else $error("kls_io_rsp: message changed before its transfer");

  assert property (@(posedge clk_i) disable iff (!rst_ni) load && candidates != '0 |=> busy_q)
  else $error("kls_io_rsp: idle cycle while a message waits");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick_onehot))
  else $error("kls_io_rsp: pick is not one-hot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid |-> (open & pick_onehot) != '0)
  else $error("kls_io_rsp: pick of a tracker without a message");

`endif

endmodule
