// Memory port
`include "kls_types.svh"

module kls_mem_port #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type axi_aw_t = logic,
    parameter type axi_w_t = logic,
    parameter type axi_b_t = logic,
    parameter type axi_ar_t = logic,
    parameter type axi_r_t = logic,
    localparam int unsigned TrackerWidth = kls_pkg::tracker_width(Cfg),
    localparam int unsigned LineAddrWidth = kls_pkg::line_addr_width(Cfg),
    localparam int unsigned EntryWidth = kls_pkg::clog2_min1(Cfg.wb_entries),
    localparam int unsigned PendingWidth = kls_pkg::clog2_min1(Cfg.pending_writes),
    localparam int unsigned BeatIndexWidth = $clog2(kls_pkg::BeatsPerLine)
) (
    input logic clk_i,
    input logic rst_ni,

    // Memory reads of the pipe
    input  logic                     mem_rd_valid_i,
    input  logic [ TrackerWidth-1:0] mem_rd_trk_i,
    input  logic [LineAddrWidth-1:0] mem_rd_addr_i,
    input  logic                     mem_rd_fwd_i,
    output logic                     mem_rd_done_valid_o,
    output logic [ TrackerWidth-1:0] mem_rd_done_trk_o,
    output logic                     mem_rd_done_error_o,

    // Read beats into the line buffers
    output logic                          rbeat_valid_o,
    output logic [      TrackerWidth-1:0] rbeat_trk_o,
    output logic [    BeatIndexWidth-1:0] rbeat_index_o,
    output logic [kls_pkg::BeatWidth-1:0] rbeat_data_o,
    output logic                          rbeat_poison_o,

    // Lines forwarded from writeback entries
    output logic                             fwd_valid_o,
    output logic [         TrackerWidth-1:0] fwd_trk_o,
    output logic [   kls_pkg::LineWidth-1:0] fwd_data_o,
    output logic [kls_pkg::BeatsPerLine-1:0] fwd_poison_o,
    output logic                             fwd_done_valid_o,
    output logic [         TrackerWidth-1:0] fwd_done_trk_o,

    // Writeback reservation
    output logic                     wb_avail_evict_o,
    output logic                     wb_avail_other_o,
    input  logic                     wb_alloc_valid_i,
    input  logic                     wb_alloc_evict_i,
    input  logic [LineAddrWidth-1:0] wb_alloc_addr_i,
    output logic [   EntryWidth-1:0] wb_alloc_idx_o,

    // Lines written into the entries' buffer slots
    input  logic                      wb_fill_valid_i,
    input  logic [    EntryWidth-1:0] wb_fill_idx_i,
    input  logic                      wb_lb_valid_i,
    input  logic [    EntryWidth-1:0] wb_lb_idx_i,
    input  logic                      wb_ack_valid_i,
    input  logic [    EntryWidth-1:0] wb_ack_idx_i,
    output logic [Cfg.wb_entries-1:0] wb_ack_seen_o,

    // Writeback commit
    input  logic                  wb_commit_valid_i,
    input  logic [EntryWidth-1:0] wb_commit_idx_i,
    input  logic                  wb_commit_write_i,
    output logic                  wb_freed_o,

    // Free writeback entries
    output logic [Cfg.wb_entries-1:0] wb_free_o,

    // Address compare at S1 and forwarding
    input  logic [        LineAddrWidth-1:0] cmp_addr_i,
    output logic                             cmp_wb_hit_o,
    output logic [           EntryWidth-1:0] cmp_wb_idx_o,
    output logic [   Cfg.pending_writes-1:0] cmp_pw_vec_o,
    input  logic [   kls_pkg::LineWidth-1:0] fwd_line_i,
    input  logic [kls_pkg::BeatsPerLine-1:0] fwd_line_poison_i,
    output logic                             pw_done_valid_o,
    output logic [         PendingWidth-1:0] pw_done_idx_o,

    // Entry lines read from the data buffer for AXI W
    output logic                          w_rd_valid_o,
    output logic [        EntryWidth-1:0] w_rd_idx_o,
    input  logic                          w_rd_ready_i,
    input  logic                          w_beat_valid_i,
    input  logic [kls_pkg::BeatWidth-1:0] w_beat_data_i,
    input  logic                          w_beat_poison_i,
    input  logic                          w_beat_last_i,
    output logic                          w_beat_ready_o,

    // AXI4 master
    output logic    axi_aw_valid_o,
    output axi_aw_t axi_aw_o,
    input  logic    axi_aw_ready_i,
    output logic    axi_w_valid_o,
    output axi_w_t  axi_w_o,
    input  logic    axi_w_ready_i,
    input  logic    axi_b_valid_i,
    input  axi_b_t  axi_b_i,
    output logic    axi_b_ready_o,
    output logic    axi_ar_valid_o,
    output axi_ar_t axi_ar_o,
    input  logic    axi_ar_ready_i,
    input  logic    axi_r_valid_i,
    input  axi_r_t  axi_r_i,
    output logic    axi_r_ready_o,

    // Errors
    output logic          error_valid_o,
    output kls_pkg::err_e error_o
);

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Trackers = Cfg.trackers;
  localparam int unsigned TrackerSlots = 1 << TrackerWidth;
  localparam int unsigned Pending = Cfg.pending_writes;
  localparam int unsigned Entries = Cfg.wb_entries;
  localparam int unsigned Beats = kls_pkg::BeatsPerLine;
  localparam int unsigned AddrWidth = Cfg.addr_width;
  localparam logic [7:0] BurstLen = 8'(Beats - 1);
  localparam logic [2:0] BurstSize = 3'($clog2(kls_pkg::BeatWidth / 8));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] RespOkay = 2'b00;

  // A beat sent to the line buffer is readable two cycles after it is presented.
  localparam int unsigned DoneDelay = 3;


  typedef logic [BeatIndexWidth-1:0] beat_index_t;

  typedef struct packed {
    trk_t       tracker;
    line_addr_t addr;
  } read_req_t;

  if (Pending > (1 << kls_pkg::AxiIdWidth) || Trackers > (1 << kls_pkg::AxiIdWidth))
  begin : gen_id_check
    $error(
        "kls_mem_port: %0d pending writes or %0d trackers do not fit the AXI ID", Pending, Trackers
    );
  end

  // Writeback buffer
  logic       issue_valid;
  wb_idx_t    issue_idx;
  line_addr_t issue_addr;
  logic       issue_ready;
  logic       write_done;
  wb_idx_t    write_done_idx;
  logic       issue_cand_valid_q;
  line_addr_t issue_cand_addr_q;

  kls_wb_buffer #(
      .Cfg(Cfg)
  ) u_wb_buffer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .avail_evict_o (wb_avail_evict_o),
      .avail_other_o (wb_avail_other_o),
      .alloc_valid_i (wb_alloc_valid_i),
      .alloc_evict_i (wb_alloc_evict_i),
      .alloc_addr_i  (wb_alloc_addr_i),
      .alloc_idx_o   (wb_alloc_idx_o),
      .fill_valid_i  (wb_fill_valid_i),
      .fill_idx_i    (wb_fill_idx_i),
      .lb_valid_i    (wb_lb_valid_i),
      .lb_idx_i      (wb_lb_idx_i),
      .ack_valid_i   (wb_ack_valid_i),
      .ack_idx_i     (wb_ack_idx_i),
      .ack_seen_o    (wb_ack_seen_o),
      .commit_valid_i(wb_commit_valid_i),
      .commit_idx_i  (wb_commit_idx_i),
      .commit_write_i(wb_commit_write_i),
      .freed_o       (wb_freed_o),
      .free_o        (wb_free_o),
      .cmp_addr_i    (cmp_addr_i),
      .cmp_hit_o     (cmp_wb_hit_o),
      .cmp_idx_o     (cmp_wb_idx_o),
      .issue_valid_o (issue_valid),
      .issue_idx_o   (issue_idx),
      .issue_addr_o  (issue_addr),
      .issue_ready_i (issue_ready),
      .done_valid_i  (write_done),
      .done_idx_i    (write_done_idx)
  );

  // Pending-write table
  pw_vec_t                  pending_q;
  line_addr_t [Pending-1:0] pending_addr_q;
  pw_vec_t                  head_match;
  logic                     head_blocked;
  logic                     pending_full;
  pw_idx_t                  pending_free;
  logic                     b_fire;
  logic                     aw_load;

  always_comb begin
    pending_free = '0;
    for (int index = Pending - 1; index >= 0; index--) begin
      if (!pending_q[index]) begin
        pending_free = pw_idx_t'(index);
      end
    end
    for (int unsigned index = 0; index < Pending; index++) begin
      cmp_pw_vec_o[index] = pending_q[index] && (pending_addr_q[index] == cmp_addr_i);
      head_match[index]   = pending_q[index] && (pending_addr_q[index] == issue_cand_addr_q);
    end
  end

  assign pending_full = &pending_q;
  assign head_blocked = |head_match;
  assign b_fire = axi_b_valid_i && axi_b_ready_o;

  // Raise RREADY and BREADY from a flop that reset clears
  logic rsp_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_ready_q <= 1'b0;
    end else begin
      rsp_ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      if (b_fire) begin
        pending_q[pw_idx_t'(axi_b_i.id)] <= 1'b0;
      end
      if (aw_load) begin
        pending_q[pending_free] <= 1'b1;
      end
    end
  end

  // Park the candidate address in the free slot
  // The slot only counts once its valid bit is set, so the write needs no issue handshake. With
  // the table full there is no free slot and the write must stay off.
  always_ff @(posedge clk_i) begin
    if (!pending_full) begin
      pending_addr_q[pending_free] <= issue_cand_addr_q;
    end
  end

  // Issue write addresses
  // The oldest committed write waits in a candidate register, so its hazard check starts from a
  // flop. A line whose earlier write still waits for B stays there, so one line never has two
  // writes in flight.
  logic    aw_valid_q;
  axi_aw_t aw_q;

  assign aw_load = issue_cand_valid_q && !pending_full && !head_blocked &&
      (!aw_valid_q || axi_aw_ready_i);
  assign issue_ready = issue_valid && (!issue_cand_valid_q || aw_load);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_cand_valid_q <= 1'b0;
    end else if (!issue_cand_valid_q || aw_load) begin
      issue_cand_valid_q <= issue_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_ready) begin
      issue_cand_addr_q <= issue_addr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (!aw_valid_q || axi_aw_ready_i) begin
      aw_valid_q <= aw_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      aw_q       <= '0;
      aw_q.id    <= kls_pkg::AxiIdWidth'(pending_free);
      aw_q.addr  <= {issue_cand_addr_q, kls_pkg::LineOffsetWidth'(0)};
      aw_q.len   <= BurstLen;
      aw_q.size  <= BurstSize;
      aw_q.burst <= BurstIncr;
    end
  end

  assign axi_aw_valid_o = aw_valid_q;
  assign axi_aw_o = aw_q;

  // Request each entry's line from the data buffer in commit order
  // The write queue and the address candidate keep commit order, so the lines come in the order
  // of their write addresses. The read starts at the commit, with the first request bypassing the
  // queue, to hide the buffer's read latency behind the address issue.
  logic                            w_queue_ready;
  logic                            w_queue_valid;
  wb_idx_t                         w_queue_head;
  logic                            w_queue_full;
  logic                            w_queue_empty;
  logic    [$clog2(Entries+1)-1:0] w_queue_count;
  logic                            w_commit;
  logic                            w_direct;
  logic                            w_request;
  logic    [$clog2(Entries+1)-1:0] w_addressed_q;
  logic                            w_addressed;
  logic                            w_sent_ready;
  logic                            w_sent_valid;
  wb_idx_t                         w_sent_head;
  logic                            w_sent_full;
  logic                            w_sent_empty;
  logic    [$clog2(Entries+1)-1:0] w_sent_count;
  logic                            w_load;
  logic                            w_last_load;
  logic                            w_valid_q;
  axi_w_t                          w_q;
  wb_idx_t                         w_entry_q;

  kls_fifo #(
      .T    (wb_idx_t),
      .Depth(Entries)
  ) u_w_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(w_commit && !w_direct),
      .push_ready_o(w_queue_ready),
      .push_data_i (wb_commit_idx_i),
      .pop_valid_o (w_queue_valid),
      .pop_ready_i (w_rd_ready_i),
      .pop_data_o  (w_queue_head),
      .full_o      (w_queue_full),
      .empty_o     (w_queue_empty),
      .count_o     (w_queue_count)
  );

  assign w_commit     = wb_commit_valid_i && wb_commit_write_i;
  assign w_direct     = w_commit && !w_queue_valid && w_rd_ready_i;
  assign w_rd_valid_o = w_queue_valid || w_commit;
  assign w_rd_idx_o   = w_queue_valid ? w_queue_head : wb_commit_idx_i;
  assign w_request    = w_rd_valid_o && w_rd_ready_i;

  // Keep the requested entries until their last beat leaves
  kls_fifo #(
      .T    (wb_idx_t),
      .Depth(Entries)
  ) u_w_sent (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(w_request),
      .push_ready_o(w_sent_ready),
      .push_data_i (w_rd_idx_o),
      .pop_valid_o (w_sent_valid),
      .pop_ready_i (w_last_load),
      .pop_data_o  (w_sent_head),
      .full_o      (w_sent_full),
      .empty_o     (w_sent_empty),
      .count_o     (w_sent_count)
  );

  // Count the lines whose address has gone and whose last beat has not
  // A line's beats wait for its address, so that an entry never frees before its write is issued.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_addressed_q <= '0;
    end else begin
      w_addressed_q <= w_addressed_q + $bits(w_addressed_q)'(aw_load) -
          $bits(w_addressed_q)'(w_last_load);
    end
  end

  assign w_addressed    = w_addressed_q != '0 || aw_load;

  // Stream the beats to AXI W
  assign w_beat_ready_o = w_addressed && (!w_valid_q || axi_w_ready_i);
  assign w_load         = w_beat_valid_i && w_beat_ready_o;
  assign w_last_load    = w_load && w_beat_last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else if (!w_valid_q || axi_w_ready_i) begin
      w_valid_q <= w_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_q       <= '0;
      w_q.data  <= w_beat_data_i;
      w_q.strb  <= '1;
      w_q.last  <= w_beat_last_i;
      w_q.user  <= w_beat_poison_i;
      w_entry_q <= w_sent_head;
    end
  end

  assign axi_w_valid_o  = w_valid_q;
  assign axi_w_o        = w_q;

  // Free the entry once its last beat is taken
  assign write_done     = w_valid_q && axi_w_ready_i && w_q.last;
  assign write_done_idx = w_entry_q;

  // Retire pending writes on B
  logic    pw_done_valid_q;
  pw_idx_t pw_done_idx_q;
  logic    b_error;

  assign axi_b_ready_o = rsp_ready_q;
  assign b_error = b_fire && (axi_b_i.resp != RespOkay);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pw_done_valid_q <= 1'b0;
      pw_done_idx_q   <= '0;
    end else begin
      pw_done_valid_q <= b_fire;
      if (b_fire) begin
        pw_done_idx_q <= pw_idx_t'(axi_b_i.id);
      end
    end
  end

  assign pw_done_valid_o = pw_done_valid_q;
  assign pw_done_idx_o   = pw_done_idx_q;

  // Queue read requests
  read_req_t                          read_push;
  read_req_t                          read_head;
  logic                               read_ready;
  logic                               read_valid;
  logic                               read_full;
  logic                               read_empty;
  logic      [$clog2(Trackers+1)-1:0] read_count;
  logic                               read_request;
  logic                               ar_load;
  logic                               ar_valid_q;
  axi_ar_t                            ar_q;

  assign read_push.tracker = mem_rd_trk_i;
  assign read_push.addr    = mem_rd_addr_i;
  assign read_request      = mem_rd_valid_i && !mem_rd_fwd_i;

  kls_fifo #(
      .T    (read_req_t),
      .Depth(Trackers)
  ) u_read_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(read_request),
      .push_ready_o(read_ready),
      .push_data_i (read_push),
      .pop_valid_o (read_valid),
      .pop_ready_i (ar_load),
      .pop_data_o  (read_head),
      .full_o      (read_full),
      .empty_o     (read_empty),
      .count_o     (read_count)
  );

  // Issue read addresses
  assign ar_load = read_valid && (!ar_valid_q || axi_ar_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (!ar_valid_q || axi_ar_ready_i) begin
      ar_valid_q <= ar_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      ar_q       <= '0;
      ar_q.id    <= kls_pkg::AxiIdWidth'(read_head.tracker);
      ar_q.addr  <= {read_head.addr, kls_pkg::LineOffsetWidth'(0)};
      ar_q.len   <= BurstLen;
      ar_q.size  <= BurstSize;
      ar_q.burst <= BurstIncr;
    end
  end

  assign axi_ar_valid_o = ar_valid_q;
  assign axi_ar_o = ar_q;

  // Count read beats per tracker
  // Bursts of different IDs may interleave, so each tracker keeps its own beat count.
  logic        [    Trackers-1:0][BeatIndexWidth-1:0] r_beat_q;
  trk_vec_t                                           r_error_q;
  logic        [TrackerSlots-1:0][BeatIndexWidth-1:0] r_beat_view;
  logic        [TrackerSlots-1:0]                     r_error_view;
  trk_t                                               r_trk;
  beat_index_t                                        r_beat;
  logic                                               r_fire;
  logic                                               r_beat_error;
  logic                                               r_done;
  logic                                               r_done_error;

  assign axi_r_ready_o = rsp_ready_q;
  assign r_fire = axi_r_valid_i && axi_r_ready_o;
  assign r_trk = trk_t'(axi_r_i.id);
  // Pad the per-tracker state to a power of two so a stray ID reads zero
  for (genvar slot = 0; slot < TrackerSlots; slot++) begin : gen_read_view
    if (slot < Trackers) begin : gen_used
      assign r_beat_view[slot]  = r_beat_q[slot];
      assign r_error_view[slot] = r_error_q[slot];
    end else begin : gen_padding
      assign r_beat_view[slot]  = '0;
      assign r_error_view[slot] = 1'b0;
    end
  end

  assign r_beat = r_beat_view[r_trk];
  assign r_beat_error = (axi_r_i.resp != RespOkay);
  assign r_done = r_fire && axi_r_i.last;
  assign r_done_error = r_error_view[r_trk] || r_beat_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_beat_q  <= '0;
      r_error_q <= '0;
    end else if (r_fire) begin
      r_beat_q[r_trk]  <= axi_r_i.last ? '0 : r_beat + 1'b1;
      r_error_q[r_trk] <= axi_r_i.last ? 1'b0 : r_done_error;
    end
  end

  // Write beats into the line buffer
  logic        rbeat_valid_q;
  trk_t        rbeat_trk_q;
  beat_index_t rbeat_index_q;
  beat_t       rbeat_data_q;
  logic        rbeat_poison_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rbeat_valid_q <= 1'b0;
    end else begin
      rbeat_valid_q <= r_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_fire) begin
      rbeat_trk_q    <= r_trk;
      rbeat_index_q  <= r_beat;
      rbeat_data_q   <= axi_r_i.data;
      rbeat_poison_q <= r_beat_error;
    end
  end

  assign rbeat_valid_o  = rbeat_valid_q;
  assign rbeat_trk_o    = rbeat_trk_q;
  assign rbeat_index_o  = rbeat_index_q;
  assign rbeat_data_o   = rbeat_data_q;
  assign rbeat_poison_o = rbeat_poison_q;

  // Report the read once its last beat is readable
  logic [DoneDelay-1:0] done_valid_q;
  trk_t [DoneDelay-1:0] done_trk_q;
  logic [DoneDelay-1:0] done_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= '0;
      done_trk_q   <= '0;
      done_error_q <= '0;
    end else begin
      done_valid_q <= {done_valid_q[DoneDelay-2:0], r_done};
      done_trk_q   <= {done_trk_q[DoneDelay-2:0], r_trk};
      done_error_q <= {done_error_q[DoneDelay-2:0], r_done && r_done_error};
    end
  end

  assign mem_rd_done_valid_o = done_valid_q[DoneDelay-1];
  assign mem_rd_done_trk_o   = done_trk_q[DoneDelay-1];
  assign mem_rd_done_error_o = done_error_q[DoneDelay-1];

  // Copy a line that the pipeline read from its writeback entry
  logic    forward;
  logic    forward_valid_q;
  trk_t    forward_trk_q;
  line_t   forward_data_q;
  poison_t forward_poison_q;

  assign forward = mem_rd_valid_i && mem_rd_fwd_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_valid_q <= 1'b0;
    end else begin
      forward_valid_q <= forward;
    end
  end

  always_ff @(posedge clk_i) begin
    if (forward) begin
      forward_trk_q    <= mem_rd_trk_i;
      forward_data_q   <= fwd_line_i;
      forward_poison_q <= fwd_line_poison_i;
    end
  end

  assign fwd_valid_o  = forward_valid_q;
  assign fwd_trk_o    = forward_trk_q;
  assign fwd_data_o   = forward_data_q;
  assign fwd_poison_o = forward_poison_q;

  // Report the forwarded line once it is readable
  logic [DoneDelay-1:0] forward_done_q;
  trk_t [DoneDelay-1:0] forward_done_trk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_done_q     <= '0;
      forward_done_trk_q <= '0;
    end else begin
      forward_done_q     <= {forward_done_q[DoneDelay-2:0], forward};
      forward_done_trk_q <= {forward_done_trk_q[DoneDelay-2:0], mem_rd_trk_i};
    end
  end

  assign fwd_done_valid_o = forward_done_q[DoneDelay-1];
  assign fwd_done_trk_o   = forward_done_trk_q[DoneDelay-1];

  // Report bus errors
  // The port sends one report per cycle and a write error goes first, so read errors wait in a
  // count. Beyond the pending writes, every further B and every failed read takes a whole burst,
  // so fewer than Pending + 3 read errors can wait.
  localparam int unsigned ReadErrorWidth = $clog2(Pending + 3);

  logic                               write_error_q;
  logic          [ReadErrorWidth-1:0] read_errors_q;
  logic                               read_error;
  logic                               send_write;
  logic                               send_read;
  logic                               error_valid_q;
  kls_pkg::err_e                      error_q;

  assign read_error = r_done && r_done_error;
  assign send_write = write_error_q;
  assign send_read  = read_errors_q != '0 && !write_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_error_q <= 1'b0;
      read_errors_q <= '0;
      error_valid_q <= 1'b0;
      error_q       <= kls_pkg::ErrNone;
    end else begin
      write_error_q <= b_error || (write_error_q && !send_write);
      read_errors_q <= read_errors_q + ReadErrorWidth'(read_error) - ReadErrorWidth'(send_read);
      error_valid_q <= send_write || send_read;
      if (send_write) begin
        error_q <= kls_pkg::ErrAxiWrite;
      end else if (send_read) begin
        error_q <= kls_pkg::ErrAxiRead;
      end
    end
  end

  assign error_valid_o = error_valid_q;
  assign error_o       = error_q;

  logic unused_status;
  assign unused_status = w_queue_full ^ w_queue_empty ^ (^w_queue_count) ^ read_full ^
      read_empty ^ (^read_count) ^ w_sent_full ^ w_sent_empty ^ (^w_sent_count) ^ (^issue_idx);

`ifndef SYNTHESIS
  // Reads open per tracker
  trk_vec_t read_open_q;
  int unsigned aw_same_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_open_q <= '0;
    end else begin
      if (r_done) begin
        read_open_q[r_trk] <= 1'b0;
      end
      if (read_request) begin
        read_open_q[mem_rd_trk_i] <= 1'b1;
      end
    end
  end

  always_comb begin
    aw_same_line = 0;
    for (int unsigned index = 0; index < Pending; index++) begin
      if (pending_q[index] && pending_addr_q[index] == aw_q.addr[AddrWidth-1:kls_pkg::LineOffsetWidth])
      begin
        aw_same_line++;
      end
    end
  end

  // AXI handshakes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_aw_valid_o && !axi_aw_ready_i |=> axi_aw_valid_o && $stable(
      axi_aw_o
  ))
  else $error("kls_mem_port: AW dropped or changed before ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_w_valid_o && !axi_w_ready_i |=> axi_w_valid_o && $stable(
      axi_w_o
  ))
  else $error("kls_mem_port: W dropped or changed before ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_ar_valid_o && !axi_ar_ready_i |=> axi_ar_valid_o && $stable(
      axi_ar_o
  ))
  else $error("kls_mem_port: AR dropped or changed before ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {axi_aw_ready_i, axi_w_ready_i, axi_b_valid_i, axi_ar_ready_i, axi_r_valid_i, mem_rd_valid_i}
  ))
  else $error("kls_mem_port: unknown handshake");

  // One write per line in flight
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_aw_valid_o |-> aw_same_line == 1)
  else
    $error(
        "kls_mem_port: write of line %h while %0d writes of it are pending",
        aw_q.addr[AddrWidth-1:kls_pkg::LineOffsetWidth],
        aw_same_line
    );

  // Responses match requests
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_fire |-> 32'(axi_b_i.id) < Pending && pending_q[pw_idx_t'(axi_b_i.id)])
  else $error("kls_mem_port: B for ID %0d, no write pending", axi_b_i.id);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_fire |-> 32'(axi_r_i.id) < Trackers && read_open_q[r_trk])
  else $error("kls_mem_port: R beat for ID %0d, no read open", axi_r_i.id);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_fire |-> axi_r_i.last == (r_beat == beat_index_t'(Beats - 1)))
  else $error("kls_mem_port: R last on beat %0d", r_beat);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mem_rd_valid_i |-> read_ready && !read_open_q[mem_rd_trk_i])
  else $error("kls_mem_port: second read for tracker %0d", mem_rd_trk_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) forward |-> !$isunknown(
      {fwd_line_i, fwd_line_poison_i}
  ))
  else $error("kls_mem_port: forward of an unknown line");

  // Queue bounds
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_commit |-> w_queue_ready)
  else $error("kls_mem_port: write line queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_request |-> w_sent_ready)
  else $error("kls_mem_port: requested line queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_load |-> w_sent_valid)
  else $error("kls_mem_port: write beat of no requested entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid_q |-> w_q.strb == '1)
  else $error("kls_mem_port: partial write strobe");

  // No lost read error
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read_errors_q == '1 |-> !read_error || send_read)
  else $error("kls_mem_port: read error count overflow");
`endif

endmodule
