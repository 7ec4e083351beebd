// Error report queue
module kls_err_queue #(
    parameter type report_t = logic,
    parameter int unsigned Sources = 7,
    parameter int unsigned Depth = 8,
    localparam int unsigned DropWidth = $clog2(Sources + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Reports, at most one per source and cycle
    input logic    [Sources-1:0] report_valid_i,
    input report_t [Sources-1:0] report_i,

    // Oldest report, one per cycle
    output logic                    valid_o,
    output report_t                 report_o,
    output logic    [DropWidth-1:0] dropped_o
);

  localparam int unsigned PtrWidth = kls_lib_pkg::kls_index_width(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned SumWidth = CountWidth + 1;
  localparam int unsigned ReportWidth = $bits(report_t);
  localparam int unsigned SourceWidth = kls_lib_pkg::kls_index_width(Sources);

  typedef logic [ReportWidth-1:0] bits_t;
  typedef logic [SumWidth-1:0] sum_t;
  typedef logic [SourceWidth-1:0] source_t;

  // Allow more sources than slots
  // Reports of one cycle beyond the depth are dropped even by an empty queue.
  if (Depth < 2 || (Depth & (Depth - 1)) != 0) begin : gen_depth_check
    $error("kls_err_queue: depth %0d must be a power of two", Depth);
  end

  logic    [   Sources-1:0]               held_valid_q;
  bits_t   [   Sources-1:0]               held_q;
  bits_t   [     Depth-1:0]               slots_q;
  logic    [  PtrWidth-1:0]               write_ptr_q;
  logic    [  PtrWidth-1:0]               read_ptr_q;
  logic    [CountWidth-1:0]               count_q;
  logic    [ DropWidth-1:0]               dropped_q;
  source_t                                first_q;
  source_t                                first_next;
  logic                                   pop;
  sum_t                                   free;
  logic    [   Sources-1:0]               accept;
  logic    [   Sources-1:0][PtrWidth-1:0] target;
  sum_t                                   accepted;
  sum_t                                   offered;
  logic    [     Depth-1:0]               slot_write;
  bits_t   [     Depth-1:0]               slot_data;

  // Register the reports
  // The slot choice then starts from flops, because the data error arrives late from the data
  // array's decoders.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= '0;
    end else begin
      held_valid_q <= report_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int source = 0; source < Sources; source++) begin
      held_q[source] <= bits_t'(report_i[source]);
    end
  end

  // Count the set bits in a balanced tree of adders
  // A running sum over the sources left a chain of adders on the path to the slots.
  function automatic sum_t count_ones(logic [Sources-1:0] bits);
    sum_t partial[Sources];
    for (int index = 0; index < Sources; index++) begin
      partial[index] = sum_t'(bits[index]);
    end
    for (int stride = 1; stride < Sources; stride *= 2) begin
      for (int index = 0; index + stride < Sources; index += 2 * stride) begin
        partial[index] = partial[index] + partial[index+stride];
      end
    end
    return partial[0];
  endfunction

  // Hand out the free slots in rotating order from the first source
  // The head leaves in every cycle, so its slot is free again for this cycle's reports.
  assign pop = (count_q != '0);
  assign free = sum_t'(Depth) - sum_t'(count_q) + sum_t'(pop);
  assign offered = count_ones(held_valid_q);
  assign accepted = (offered < free) ? offered : free;

  // Mark the sources ahead of each source in the rotation
  // Each bit depends on first_q alone: an earlier source is ahead unless the rotation starts
  // between the two, and a later one is ahead only if it does.
  always_comb begin
    logic [Sources-1:0] ahead;
    sum_t               rank;
    first_next = first_q;
    for (int source = 0; source < Sources; source++) begin
      for (int other = 0; other < Sources; other++) begin
        if (other < source) begin
          ahead[other] = !(other < int'(first_q) && int'(first_q) <= source);
        end else begin
          ahead[other] = source < int'(first_q) && int'(first_q) <= other;
        end
      end
      rank = count_ones(held_valid_q & ahead);
      accept[source] = held_valid_q[source] && (rank < free);
      if (held_valid_q[source] && rank == free - 1'b1) begin
        first_next = (source == Sources - 1) ? '0 : source_t'(source + 1);
      end
    end
  end

  // Place the accepted reports in source order
  always_comb begin
    logic [ Sources-1:0] lower;
    logic [PtrWidth-1:0] order;
    for (int source = 0; source < Sources; source++) begin
      lower = (Sources)'((1 << source) - 1);
      order = PtrWidth'(count_ones(accept & lower));
      target[source] = write_ptr_q + order;
    end
  end

  // Steer the accepted reports into their slots
  always_comb begin
    for (int slot = 0; slot < Depth; slot++) begin
      slot_write[slot] = 1'b0;
      slot_data[slot]  = '0;
      for (int source = 0; source < Sources; source++) begin
        if (accept[source] && target[source] == PtrWidth'(slot)) begin
          slot_write[slot] = 1'b1;
          slot_data[slot]  = slot_data[slot] | held_q[source];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Depth; slot++) begin
      if (slot_write[slot]) begin
        slots_q[slot] <= slot_data[slot];
      end
    end
  end

  // Advance pointers and count, and count the reports that found no slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      dropped_q   <= '0;
      first_q     <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + PtrWidth'(accepted);
      read_ptr_q  <= read_ptr_q + PtrWidth'(pop);
      count_q     <= CountWidth'(sum_t'(count_q) - sum_t'(pop) + accepted);
      dropped_q   <= DropWidth'(offered - accepted);
      if (offered != accepted) begin
        first_q <= first_next;
      end
    end
  end

  assign valid_o   = pop;
  assign report_o  = report_t'(slots_q[read_ptr_q]);
  assign dropped_o = dropped_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Depth)
  else $error("kls_err_queue: count %0d past depth %0d", count_q, Depth);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   count_q == '0 && 32'(offered) <= Depth |-> offered == accepted)
  else $error("kls_err_queue: report dropped by an empty queue");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   offered != accepted |=> 32'(count_q) == Depth)
  else $error("kls_err_queue: report dropped while a slot was free");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(slot_write) == 32'(accepted))
  else $error("kls_err_queue: %0d slots written for %0d reports", $countones(slot_write), accepted);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(first_q) < Sources)
  else $error("kls_err_queue: rotation starts at source %0d of %0d", first_q, Sources);
  assert property (@(posedge clk_i) disable iff (!rst_ni) offered != accepted |-> accepted == free)
  else
    $error("kls_err_queue: %0d of %0d free slots taken while reports were dropped", accepted, free);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(report_valid_i))
  else $error("kls_err_queue: unknown report valid");

  // Keep the reports of every cycle that found slots, oldest cycle first
  // The reports of one cycle may leave in any order, and the ones beyond the free slots are
  // dropped, so a leaving report is looked up among all reports of the oldest cycle.
  bits_t              offers_q         [$];
  int unsigned        cycle_size_q     [$];
  int unsigned        cycle_left_q     [$];
  int unsigned        waiting;
  int unsigned        leave_index;
  logic               leave_known;
  logic        [31:0] drops_expected_q;

  always_comb begin
    waiting = 0;
    foreach (cycle_left_q[index]) waiting += cycle_left_q[index];
    leave_known = 1'b0;
    leave_index = 0;
    if (cycle_size_q.size() != 0) begin
      for (int unsigned index = 0; index < cycle_size_q[0]; index++) begin
        if (!leave_known && offers_q[index] === bits_t'(report_o)) begin
          leave_known = 1'b1;
          leave_index = index;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offers_q.delete();
      cycle_size_q.delete();
      cycle_left_q.delete();
      drops_expected_q <= '0;
    end else begin
      int unsigned size;
      int unsigned left;
      int unsigned offers;
      int unsigned room;
      int unsigned taken;

      // Take the leaving report out of the oldest cycle
      if (valid_o && leave_known) begin
        offers_q.delete(leave_index);
        size = cycle_size_q.pop_front() - 1;
        left = cycle_left_q.pop_front() - 1;
        if (left == 0) begin
          repeat (size) void'(offers_q.pop_front());
        end else begin
          cycle_size_q.push_front(size);
          cycle_left_q.push_front(left);
        end
      end

      // Add this cycle's reports, as many taken as slots are free
      offers = 0;
      for (int source = 0; source < Sources; source++) begin
        if (held_valid_q[source]) begin
          offers_q.push_back(held_q[source]);
          offers++;
        end
      end
      room  = Depth - waiting + 32'(valid_o);
      taken = (offers < room) ? offers : room;
      if (taken != 0) begin
        cycle_size_q.push_back(offers);
        cycle_left_q.push_back(taken);
      end else begin
        repeat (offers) void'(offers_q.pop_back());
      end
      drops_expected_q <= offers - taken;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == (waiting != 0))
  else $error("kls_err_queue: valid %b with %0d reports taken and not sent", valid_o, waiting);
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> leave_known)
  else $error("kls_err_queue: report %h sent out of order, twice or never offered", report_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(dropped_o) == drops_expected_q)
  else $error("kls_err_queue: %0d drops counted, %0d expected", dropped_o, drops_expected_q);
`endif

endmodule
