// Writeback buffer
`include "kls_types.svh"

module kls_wb_buffer #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    localparam int unsigned LineAddrWidth = kls_pkg::line_addr_width(Cfg),
    localparam int unsigned EntryWidth = kls_pkg::clog2_min1(Cfg.wb_entries)
) (
    input logic clk_i,
    input logic rst_ni,

    // Reservation
    output logic                     avail_evict_o,
    output logic                     avail_other_o,
    input  logic                     alloc_valid_i,
    input  logic                     alloc_evict_i,
    input  logic [LineAddrWidth-1:0] alloc_addr_i,
    output logic [   EntryWidth-1:0] alloc_idx_o,

    // Lines written into the entries' buffer slots
    input  logic                      fill_valid_i,
    input  logic [    EntryWidth-1:0] fill_idx_i,
    input  logic                      lb_valid_i,
    input  logic [    EntryWidth-1:0] lb_idx_i,
    input  logic                      ack_valid_i,
    input  logic [    EntryWidth-1:0] ack_idx_i,
    output logic [Cfg.wb_entries-1:0] ack_seen_o,

    // Commit and release
    input  logic                  commit_valid_i,
    input  logic [EntryWidth-1:0] commit_idx_i,
    input  logic                  commit_write_i,
    output logic                  freed_o,

    // Free entries
    output logic [Cfg.wb_entries-1:0] free_o,

    // Address compare
    input  logic [LineAddrWidth-1:0] cmp_addr_i,
    output logic                     cmp_hit_o,
    output logic [   EntryWidth-1:0] cmp_idx_o,

    // Memory writes
    output logic                     issue_valid_o,
    output logic [   EntryWidth-1:0] issue_idx_o,
    output logic [LineAddrWidth-1:0] issue_addr_o,
    input  logic                     issue_ready_i,
    input  logic                     done_valid_i,
    input  logic [   EntryWidth-1:0] done_idx_i
);

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Entries = Cfg.wb_entries;
  localparam int unsigned CountWidth = $clog2(Entries + 1);
  localparam int unsigned OtherFloor = Cfg.wb_evict_reserved + Cfg.wb_delete_reserved;

  typedef enum logic [1:0] {
    EntryFree,
    EntryHeld,
    EntryQueued,
    EntryWriting
  } entry_state_e;

  typedef logic [Entries-1:0] entry_vec_t;
  typedef logic [CountWidth-1:0] count_t;

  if (Entries <= OtherFloor) begin : gen_reserve_check
    $error("kls_wb_buffer: %0d entries leave none beyond the %0d reserved", Entries, OtherFloor);
  end

  entry_state_e [Entries-1:0] state_q;
  entry_state_e [Entries-1:0] state_d;
  line_addr_t   [Entries-1:0] addr_q;
  entry_vec_t                 ack_seen_q;
  entry_vec_t   [Entries-1:0] newer_q;
  entry_vec_t                 free_d;
  count_t                     free_count_d;
  wb_idx_t                    first_free_d;
  wb_idx_t                    second_free_d;
  logic                       avail_evict_q;
  logic                       avail_other_q;
  logic                       spare_evict_q;
  logic                       spare_other_q;
  wb_idx_t                    first_free_q;
  wb_idx_t                    second_free_q;
  logic                       reserved_q;
  wb_idx_t                    reserved_idx_q;
  entry_vec_t                 match;
  entry_vec_t                 newest;
  logic                       freed_q;
  count_t                     freed_backlog_q;
  count_t                     freed_total;
  logic                       commit_free;
  logic                       queue_push;
  logic                       queue_ready;
  logic                       queue_valid;
  wb_idx_t                    queue_head;
  logic                       queue_full;
  logic                       queue_empty;
  count_t                     queue_count;

  // Step the entry states
  assign commit_free = commit_valid_i && !commit_write_i;
  assign queue_push  = commit_valid_i && commit_write_i;

  always_comb begin
    state_d = state_q;
    if (alloc_valid_i) begin
      state_d[alloc_idx_o] = EntryHeld;
    end
    if (commit_valid_i) begin
      state_d[commit_idx_i] = commit_write_i ? EntryQueued : EntryFree;
    end
    if (issue_valid_o && issue_ready_i) begin
      state_d[queue_head] = EntryWriting;
    end
    if (done_valid_i) begin
      state_d[done_idx_i] = EntryFree;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {Entries{EntryFree}};
    end else begin
      state_q <= state_d;
    end
  end

  // Record the line and its age at reservation
  // The line and age of the next entry are written whenever that entry is free, because a free
  // entry's line and age are never read. The late reservation from S3 then only sets the state.
  logic alloc_free;

  assign alloc_free = state_q[alloc_idx_o] == EntryFree;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_seen_q <= '0;
      newer_q    <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (ack_valid_i && ack_idx_i == wb_idx_t'(entry)) begin
          ack_seen_q[entry] <= 1'b1;
        end
      end
      if (alloc_valid_i) begin
        ack_seen_q[alloc_idx_o] <= 1'b0;
      end
      if (alloc_free) begin
        for (int unsigned entry = 0; entry < Entries; entry++) begin
          newer_q[alloc_idx_o][entry] <= (wb_idx_t'(entry) != alloc_idx_o);
          newer_q[entry][alloc_idx_o] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_free) begin
      addr_q[alloc_idx_o] <= alloc_addr_i;
    end
  end

  // Ack data is final, so the slice drops a victim line that comes after it.
  assign ack_seen_o = ack_seen_q;

  // Count free entries after this cycle, before this cycle's reservation
  // Only commits without a write and finished writes add to the free set, so neither the
  // write-issue handshake nor the reservation from S3 enters this path. The reservation is
  // registered and taken off when the flags are read in the next cycle.
  always_comb begin
    free_count_d  = '0;
    first_free_d  = '0;
    second_free_d = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      free_d[entry] = state_q[entry] == EntryFree;
      if ((commit_free && commit_idx_i == wb_idx_t'(entry)) ||
          (done_valid_i && done_idx_i == wb_idx_t'(entry))) begin
        free_d[entry] = 1'b1;
      end
      free_count_d += count_t'(free_d[entry]);
      if (free_d[entry]) begin
        second_free_d = first_free_d;
        first_free_d  = wb_idx_t'(entry);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_evict_q  <= 1'b1;
      avail_other_q  <= 1'b1;
      spare_evict_q  <= 1'b1;
      spare_other_q  <= 1'b1;
      first_free_q   <= '0;
      second_free_q  <= '0;
      reserved_q     <= 1'b0;
      reserved_idx_q <= '0;
    end else begin
      avail_evict_q  <= free_count_d != '0;
      avail_other_q  <= free_count_d > count_t'(OtherFloor);
      spare_evict_q  <= free_count_d > count_t'(1);
      spare_other_q  <= free_count_d > count_t'(OtherFloor + 1);
      first_free_q   <= first_free_d;
      second_free_q  <= second_free_d;
      reserved_q     <= alloc_valid_i;
      reserved_idx_q <= alloc_idx_o;
    end
  end

  // Leave out the entry reserved in the last cycle
  // That entry was free before its reservation, so it is counted in the registered flags and may
  // be the first free entry.
  assign avail_evict_o = reserved_q ? spare_evict_q : avail_evict_q;
  assign avail_other_o = reserved_q ? spare_other_q : avail_other_q;
  assign alloc_idx_o = (reserved_q && first_free_q == reserved_idx_q) ? second_free_q : first_free_q;

  // Announce each freed entry once
  // Two entries can free in one cycle, so the second wake-up waits a cycle.
  assign freed_total = freed_backlog_q + count_t'(commit_free) + count_t'(done_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q         <= 1'b0;
      freed_backlog_q <= '0;
    end else begin
      freed_q         <= (freed_total != '0);
      freed_backlog_q <= (freed_total != '0) ? freed_total - 1'b1 : '0;
    end
  end

  assign freed_o = freed_q;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      free_o[entry] = state_q[entry] == EntryFree;
    end
  end

  // Find the newest entry of the compared line
  always_comb begin
    cmp_idx_o = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      match[entry] = (state_q[entry] != EntryFree) && (addr_q[entry] == cmp_addr_i);
    end
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      newest[entry] = match[entry];
      for (int unsigned other = 0; other < Entries; other++) begin
        if (match[other] && newer_q[other][entry]) begin
          newest[entry] = 1'b0;
        end
      end
      if (newest[entry]) begin
        cmp_idx_o = cmp_idx_o | wb_idx_t'(entry);
      end
    end
  end

  assign cmp_hit_o = |match;

  // Queue committed writes in commit order
  kls_fifo #(
      .T    (wb_idx_t),
      .Depth(Entries)
  ) u_write_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(queue_push),
      .push_ready_o(queue_ready),
      .push_data_i (commit_idx_i),
      .pop_valid_o (queue_valid),
      .pop_ready_i (issue_ready_i),
      .pop_data_o  (queue_head),
      .full_o      (queue_full),
      .empty_o     (queue_empty),
      .count_o     (queue_count)
  );

  assign issue_valid_o = queue_valid;
  assign issue_idx_o   = queue_head;
  assign issue_addr_o  = addr_q[queue_head];

  logic unused_alloc_evict;
  logic unused_writes;
  logic unused_queue_status;
  assign unused_alloc_evict = alloc_evict_i;
  assign unused_writes = ^{fill_valid_i, fill_idx_i, lb_valid_i, lb_idx_i};
  assign unused_queue_status = queue_ready ^ queue_full ^ queue_empty ^ (^queue_count);

`ifndef SYNTHESIS
  logic [CountWidth:0] free_now;
  logic [CountWidth:0] newest_count;

  always_comb begin
    free_now = '0;
    newest_count = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      free_now += (CountWidth + 1)'(state_q[entry] == EntryFree);
      newest_count += (CountWidth + 1)'(newest[entry]);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {alloc_valid_i, fill_valid_i, lb_valid_i, ack_valid_i, commit_valid_i}
  ))
  else $error("kls_wb_buffer: unknown valid");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_valid_i && alloc_evict_i |-> avail_evict_o)
  else $error("kls_wb_buffer: eviction reserved with no free entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_valid_i && !alloc_evict_i |-> avail_other_o)
  else $error("kls_wb_buffer: entry reserved past the eviction and deletion reserves");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   avail_other_o == (32'(free_now) > OtherFloor) &&
                   avail_evict_o == (free_now != '0))
  else $error("kls_wb_buffer: availability does not match %0d free entries", free_now);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_valid_i |-> state_q[alloc_idx_o] == EntryFree)
  else $error("kls_wb_buffer: entry %0d reserved while in use", alloc_idx_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fill_valid_i |-> state_q[fill_idx_i] == EntryHeld)
  else $error("kls_wb_buffer: victim data for entry %0d, not reserved", fill_idx_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ack_valid_i |-> state_q[ack_idx_i] == EntryHeld)
  else $error("kls_wb_buffer: ack data for entry %0d, not reserved", ack_idx_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lb_valid_i |-> state_q[lb_idx_i] == EntryHeld)
  else $error("kls_wb_buffer: line copy into entry %0d, not reserved", lb_idx_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_valid_i |-> state_q[commit_idx_i] == EntryHeld)
  else $error("kls_wb_buffer: commit of entry %0d, not reserved", commit_idx_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid_i |-> state_q[done_idx_i] == EntryWriting)
  else $error("kls_wb_buffer: write done for entry %0d, not writing", done_idx_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_valid_o |-> state_q[issue_idx_o] == EntryQueued)
  else $error("kls_wb_buffer: queued entry %0d not committed", issue_idx_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(commit_valid_i && done_valid_i && commit_idx_i == done_idx_i))
  else $error("kls_wb_buffer: commit and write done on one entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_push |-> queue_ready)
  else $error("kls_wb_buffer: write queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmp_hit_o == (newest_count == 1))
  else $error("kls_wb_buffer: %0d newest entries for one line", newest_count);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(freed_backlog_q) <= Entries)
  else $error("kls_wb_buffer: wake-up backlog %0d", freed_backlog_q);
`endif

endmodule
