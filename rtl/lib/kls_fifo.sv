// Flip-flop FIFO
module kls_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_valid_i,
    output logic                  push_ready_o,
    input  T                      push_data_i,
    output logic                  pop_valid_o,
    input  logic                  pop_ready_i,
    output T                      pop_data_o,
    output logic                  full_o,
    output logic                  empty_o,
    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned PtrWidth = kls_lib_pkg::kls_index_width(Depth);
  localparam logic [PtrWidth-1:0] LastSlot = PtrWidth'(Depth - 1);

  // Keep large queues out of flip-flops
  if (Depth < 1 || Depth * unsigned'($bits(T)) > kls_lib_pkg::RamFlopMaxBits) begin : gen_size_check
    $error("kls_fifo: %0d entries of %0d bits do not fit in flip-flops", Depth, $bits(T));
  end

  T                      slots_q     [Depth];
  logic [  PtrWidth-1:0] write_ptr_q;
  logic [  PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic                  push;
  logic                  pop;

  assign full_o = (count_q == CountWidth'(Depth));
  assign empty_o = (count_q == '0);
  assign count_o = count_q;
  assign push_ready_o = !full_o;
  assign pop_valid_o = !empty_o;

  // Pad the read view to a power of two, so a pointer past the last slot reads a defined value in
  // every tool
  localparam int unsigned ViewSlots = 1 << PtrWidth;

  T slot_view[ViewSlots];

  for (genvar slot = 0; slot < ViewSlots; slot++) begin : gen_view
    if (slot < Depth) begin : gen_used
      assign slot_view[slot] = slots_q[slot];
    end else begin : gen_padding
      assign slot_view[slot] = '0;
    end
  end

  assign pop_data_o = slot_view[read_ptr_q];
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // Store pushed entries
  always_ff @(posedge clk_i) begin
    if (push) begin
      slots_q[write_ptr_q] <= push_data_i;
    end
  end

  // Advance pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LastSlot) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LastSlot) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !full_o)
  else $error("kls_fifo: push accepted while full");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> !empty_o)
  else $error("kls_fifo: pop accepted while empty");
  if (Depth + 1 < (1 << CountWidth)) begin : gen_count_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Depth))
    else $error("kls_fifo: count %0d past depth %0d", count_q, Depth);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({push_valid_i, pop_ready_i}))
  else $error("kls_fifo: unknown handshake");

  // Keep the accepted entries in order
  T pushed_q[$];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q.delete();
    end else begin
      if (pop) begin
        void'(pushed_q.pop_front());
      end
      if (push) begin
        pushed_q.push_back(push_data_i);
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) == pushed_q.size())
  else
    $error("kls_fifo: count %0d for %0d entries pushed and not popped", count_q, pushed_q.size());
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pop_valid_o |-> pushed_q.size() != 0 && pop_data_o === pushed_q[0])
  else $error("kls_fifo: head is not the oldest entry pushed");
`endif

endmodule
