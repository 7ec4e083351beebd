// Snoop issue and ack collection
`include "kls_types.svh"

module kls_directory #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type snp_req_t = logic,
    parameter type snp_ack_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // Snoops from S4
    output logic                                                       snp_avail_o,
    input  logic             [                                    1:0] snp_held_i,
    input  logic                                                       snp_send_valid_i,
    input  kls_pkg::snp_op_e                                           snp_send_op_i,
    input  logic             [      kls_pkg::line_addr_width(Cfg)-1:0] snp_send_addr_i,
    input  logic             [                          Cfg.cores-1:0] snp_send_targets_i,
    input  logic                                                       snp_send_owner_i,
    input  logic             [        kls_pkg::tracker_width(Cfg)-1:0] snp_send_trk_i,
    input  logic                                                       snp_send_to_wb_i,
    input  logic             [kls_pkg::clog2_min1(Cfg.wb_entries)-1:0] snp_send_wb_idx_i,

    // Completions toward the trackers
    output logic                                   acks_done_valid_o,
    output logic [kls_pkg::tracker_width(Cfg)-1:0] acks_done_trk_o,
    output logic                                   acks_done_data_o,
    output logic                                   compack_valid_o,
    output logic [kls_pkg::tracker_width(Cfg)-1:0] compack_trk_o,
    output logic                                   compack_data_o,
    input  logic [               Cfg.trackers-1:0] compack_expected_i,

    // Snoop channel
    output logic     snp_valid_o,
    output snp_req_t snp_o,
    input  logic     snp_ready_i,

    // Ack channel
    input logic     snp_ack_valid_i,
    input snp_ack_t snp_ack_i,

    // Ack data to the line buffer
    output logic                                   lb_ack_valid_o,
    output logic [kls_pkg::tracker_width(Cfg)-1:0] lb_ack_trk_o,
    output logic [         kls_pkg::LineWidth-1:0] lb_ack_data_o,
    output logic [      kls_pkg::BeatsPerLine-1:0] lb_ack_poison_o,

    // Ack data to a writeback entry
    output logic                                           wb_ack_valid_o,
    output logic [kls_pkg::clog2_min1(Cfg.wb_entries)-1:0] wb_ack_idx_o,
    output logic [                 kls_pkg::LineWidth-1:0] wb_ack_data_o,
    output logic [              kls_pkg::BeatsPerLine-1:0] wb_ack_poison_o,

    // Errors
    output logic          error_valid_o,
    output kls_pkg::err_e error_o
);

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Trackers = Cfg.trackers;
  localparam int unsigned SnoopSlots = 4;
  localparam int unsigned SnoopCountWidth = $clog2(SnoopSlots + 1);

  // Kinds of completion sent to the trackers
  typedef enum logic {
    DoneAcks    = 1'b0,
    DoneCompAck = 1'b1
  } done_kind_e;

  typedef struct packed {
    logic       valid;
    done_kind_e kind;
    trk_t       tracker;
    logic       data;
  } done_t;

  // Snoop queue
  snp_req_t                        snoop_push;
  logic                            snoop_full;
  logic      [SnoopCountWidth-1:0] snoop_count;

  // Per-tracker ack state
  core_vec_t                       pending_q       [Trackers];
  logic      [       Trackers-1:0] data_seen_q;
  logic      [       Trackers-1:0] to_wb_q;
  logic      [       Trackers-1:0] owner_q;
  wb_idx_t                         wb_idx_q        [Trackers];
  logic      [       Trackers-1:0] compack_taken_q;

  // Ack stage
  logic                            ack_valid_q;
  snp_ack_t                        ack_q;
  trk_t                            ack_trk;
  trk_vec_t                        ack_select;
  core_vec_t                       ack_core_bit;
  logic                            ack_is_snoop;
  logic                            ack_is_compack;
  logic                            ack_has_data;
  core_vec_t                       ack_pending;
  logic                            ack_data_seen;
  logic                            ack_to_wb;
  logic                            ack_owner;
  logic                            ack_snoop_data;
  wb_idx_t                         ack_wb_idx;
  logic                            ack_expected;
  logic                            ack_taken;
  logic                            snoop_ack_good;
  logic                            compack_good;
  logic                            ack_bad;
  logic                            ack_last;
  done_t                           done_now;

  // Delay to line-buffer visibility
  done_t                           done_wait_q;
  done_t                           done_out_q;

  // Queue the snoop with the byte address of the line
  always_comb begin
    snoop_push          = '0;
    snoop_push.snoop_id = snp_send_trk_i;
    snoop_push.targets  = snp_send_targets_i;
    snoop_push.addr     = {snp_send_addr_i, kls_pkg::LineOffsetWidth'(0)};
    snoop_push.opcode   = snp_send_op_i;
  end

  kls_fifo #(
      .T    (snp_req_t),
      .Depth(SnoopSlots)
  ) u_snoop_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(snp_send_valid_i),
      .push_ready_o(),
      .push_data_i (snoop_push),
      .pop_valid_o (snp_valid_o),
      .pop_ready_i (snp_ready_i),
      .pop_data_o  (snp_o),
      .full_o      (snoop_full),
      .empty_o     (),
      .count_o     (snoop_count)
  );

  // Offer a slot only if one is left after the snoop that S4 pushes now.
  // S3 reserves in this cycle and pushes one cycle later, so it needs room beside that push. A
  // victim under a pool pointer pushes two cycles later still, and holds its slot until then.
  assign snp_avail_o = (snoop_count + SnoopCountWidth'(snp_send_valid_i) +
                        SnoopCountWidth'(snp_held_i)) < SnoopCountWidth'(SnoopSlots);

  // Register the incoming ack
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q <= 1'b0;
    end else begin
      ack_valid_q <= snp_ack_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (snp_ack_valid_i) begin
      ack_q <= snp_ack_i;
    end
  end

  // Decode the ack
  assign ack_trk = ack_q.id;
  assign ack_core_bit = core_vec_t'(1) << ack_q.core;
  assign ack_is_snoop = (ack_q.ack == kls_pkg::AckNoData) || (ack_q.ack == kls_pkg::AckData);
  assign ack_is_compack = (ack_q.ack == kls_pkg::CompAck) || (ack_q.ack == kls_pkg::CompAckData);
  assign ack_has_data = (ack_q.ack == kls_pkg::AckData) || (ack_q.ack == kls_pkg::CompAckData);

  // Take snoop data only from an owner pointer's core.
  // Any other snooped core can only hold a clean or stale copy, so its data is dropped.
  assign ack_snoop_data = ack_is_snoop && ack_has_data && ack_owner;

  // Read the ack's tracker state through a one-hot select.
  // An id past the last tracker selects nothing and reads as zero, so it is rejected.
  always_comb begin
    for (int unsigned index = 0; index < Trackers; index++) begin
      ack_select[index] = (32'(ack_trk) == index);
    end
  end

  always_comb begin
    ack_pending   = '0;
    ack_data_seen = 1'b0;
    ack_to_wb     = 1'b0;
    ack_owner     = 1'b0;
    ack_wb_idx    = '0;
    ack_expected  = 1'b0;
    ack_taken     = 1'b0;
    for (int unsigned index = 0; index < Trackers; index++) begin
      if (ack_select[index]) begin
        ack_pending |= pending_q[index];
        ack_data_seen |= data_seen_q[index];
        ack_to_wb |= to_wb_q[index];
        ack_owner |= owner_q[index];
        ack_wb_idx |= wb_idx_q[index];
        ack_expected |= compack_expected_i[index];
        ack_taken |= compack_taken_q[index];
      end
    end
  end

  // Check the ack against its snoop or CompAck
  assign snoop_ack_good = ack_valid_q && ack_is_snoop && |(ack_pending & ack_core_bit);
  assign compack_good = ack_valid_q && ack_is_compack && ack_expected && !ack_taken;
  assign ack_bad = ack_valid_q && !snoop_ack_good && !compack_good;
  assign ack_last = snoop_ack_good && ((ack_pending & ~ack_core_bit) == '0);

  // Route ack data by the snoop's destination
  assign lb_ack_valid_o = (snoop_ack_good && !ack_to_wb && ack_snoop_data) ||
      (compack_good && ack_has_data);
  assign lb_ack_trk_o = ack_trk;
  assign lb_ack_data_o = ack_q.data;
  assign lb_ack_poison_o = ack_q.poison;

  assign wb_ack_valid_o = snoop_ack_good && ack_to_wb && ack_snoop_data;
  assign wb_ack_idx_o = ack_wb_idx;
  assign wb_ack_data_o = ack_q.data;
  assign wb_ack_poison_o = ack_q.poison;

  // Start a completion on the last ack or a good CompAck
  always_comb begin
    done_now = '0;
    done_now.tracker = ack_trk;
    if (ack_last) begin
      done_now.valid = 1'b1;
      done_now.kind  = DoneAcks;
      done_now.data  = ack_data_seen || ack_snoop_data;
    end else if (compack_good) begin
      done_now.valid = 1'b1;
      done_now.kind  = DoneCompAck;
      done_now.data  = ack_has_data;
    end
  end

  // Track acks per tracker
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < Trackers; index++) begin
        pending_q[index] <= '0;
        wb_idx_q[index]  <= '0;
      end
      data_seen_q <= '0;
      to_wb_q     <= '0;
      owner_q     <= '0;
    end else begin
      for (int unsigned index = 0; index < Trackers; index++) begin
        if (snp_send_valid_i && 32'(snp_send_trk_i) == index) begin
          pending_q[index]   <= snp_send_targets_i;
          data_seen_q[index] <= 1'b0;
          to_wb_q[index]     <= snp_send_to_wb_i;
          owner_q[index]     <= snp_send_owner_i;
          wb_idx_q[index]    <= snp_send_wb_idx_i;
        end else if (snoop_ack_good && ack_select[index]) begin
          pending_q[index]   <= ack_pending & ~ack_core_bit;
          data_seen_q[index] <= ack_data_seen || ack_snoop_data;
        end
      end
    end
  end

  // Take one CompAck per expected period.
  // A CompAck stays flagged until the trackers drop their expectation, to catch a duplicate that
  // arrives before the first one's completion reaches them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compack_taken_q <= '0;
    end else begin
      for (int unsigned index = 0; index < Trackers; index++) begin
        compack_taken_q[index] <= compack_expected_i[index] &&
            (compack_taken_q[index] || (compack_good && ack_select[index]));
      end
    end
  end

  // Delay completions until ack data is readable from the line buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_wait_q <= '0;
      done_out_q  <= '0;
    end else begin
      done_wait_q <= done_now;
      done_out_q  <= done_wait_q;
    end
  end

  assign acks_done_valid_o = done_out_q.valid && (done_out_q.kind == DoneAcks);
  assign acks_done_trk_o = done_out_q.tracker;
  assign acks_done_data_o = done_out_q.data;
  assign compack_valid_o = done_out_q.valid && (done_out_q.kind == DoneCompAck);
  assign compack_trk_o = done_out_q.tracker;
  assign compack_data_o = done_out_q.data;

  // Report a bad ack
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_o <= 1'b0;
      error_o       <= kls_pkg::ErrNone;
    end else begin
      error_valid_o <= ack_bad;
      error_o       <= ack_bad ? kls_pkg::ErrBadAck : kls_pkg::ErrNone;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) snp_send_valid_i |-> !snoop_full)
  else $error("kls_directory: snoop pushed into a full queue");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snp_send_valid_i |-> 32'(snp_send_trk_i) < Trackers && snp_send_targets_i != '0)
  else $error("kls_directory: snoop with a bad tracker or no target");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snp_send_valid_i |-> pending_q[snp_send_trk_i] == '0)
  else $error("kls_directory: tracker %0d sent a snoop with acks outstanding", snp_send_trk_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snp_send_valid_i |-> !(done_wait_q.valid && done_wait_q.kind == DoneAcks &&
                             done_wait_q.tracker == snp_send_trk_i))
  else $error("kls_directory: tracker %0d sent a snoop before its acks were done", snp_send_trk_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snp_valid_o && !snp_ready_i |=> snp_valid_o && $stable(
      snp_o
  ))
  else $error("kls_directory: snoop changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(lb_ack_valid_o && wb_ack_valid_o))
  else $error("kls_directory: ack data routed twice");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(snoop_ack_good && compack_good))
  else $error("kls_directory: ack taken as both kinds");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {snp_ack_valid_i, snp_send_valid_i, snp_ready_i}
  ))
  else $error("kls_directory: unknown handshake");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_valid_q |-> !$isunknown(
      {ack_q.ack, ack_q.id, ack_q.core}
  ))
  else $error("kls_directory: unknown ack header");
`endif

endmodule
