// Sharer pool
module kls_pool #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    localparam int unsigned IndexWidth = kls_pkg::pool_index_width(Cfg),
    localparam int unsigned CountWidth = $clog2(Cfg.pool_entries + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Vector read, answered two cycles later
    input  logic                  read_i,
    input  logic [IndexWidth-1:0] read_index_i,
    output logic                  read_valid_o,
    output logic [ Cfg.cores-1:0] read_vector_o,
    output logic                  read_corrected_o,
    output logic                  read_uncorrectable_o,

    // Whole-entry write at S4
    input logic                  write_i,
    input logic [IndexWidth-1:0] write_index_i,
    input logic [ Cfg.cores-1:0] write_vector_i,

    // Free list, changed at the S3 commit
    output logic                  take_valid_o,
    output logic [IndexWidth-1:0] take_index_o,
    input  logic                  take_i,
    input  logic                  free_i,
    input  logic [IndexWidth-1:0] free_index_i,
    output logic [CountWidth-1:0] free_count_o
);

  localparam int unsigned Entries = Cfg.pool_entries;
  localparam int unsigned VectorWidth = Cfg.cores;
  localparam int unsigned CheckWidth = kls_lib_pkg::kls_secded_check_width(VectorWidth);
  localparam int unsigned ReadyDepth = 4;
  localparam int unsigned ReadyPtrWidth = $clog2(ReadyDepth);
  localparam int unsigned ReadyCountWidth = $clog2(ReadyDepth + 1);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [VectorWidth-1:0] vector_t;
  typedef logic [VectorWidth+CheckWidth-1:0] word_t;
  typedef logic [ReadyCountWidth:0] ready_sum_t;

  localparam index_t LastIndex = index_t'(Entries - 1);

  if (Entries < 2 || Entries > (1 << IndexWidth)) begin : gen_size_check
    $error("kls_pool: %0d entries do not fit %0d index bits", Entries, IndexWidth);
  end

  // Vector array with check bits
  logic    [CheckWidth-1:0] write_check;
  word_t                    ram_wdata;
  word_t                    ram_rdata;
  vector_t                  vector_fixed;
  logic    [CheckWidth-1:0] syndrome;
  logic                     single_error;
  logic                     double_error;
  logic                     read_q;
  logic                     read_valid_q;
  logic                     corrected_q;
  logic                     uncorrectable_q;
  vector_t                  vector_q;

  kls_secded_enc #(
      .DataWidth(VectorWidth)
  ) u_enc (
      .data_i (write_vector_i),
      .check_o(write_check)
  );

  assign ram_wdata = {write_check, write_vector_i};

  kls_ram_1r1w #(
      .Depth(Entries),
      .Width(VectorWidth + CheckWidth)
  ) u_vector_ram (
      .clk_i  (clk_i),
      .re_i   (read_i),
      .raddr_i(read_index_i),
      .rdata_o(ram_rdata),
      .we_i   (write_i),
      .waddr_i(write_index_i),
      .wdata_i(ram_wdata)
  );

  kls_secded_dec #(
      .DataWidth(VectorWidth)
  ) u_dec (
      .data_i        (ram_rdata[VectorWidth-1:0]),
      .check_i       (ram_rdata[VectorWidth+:CheckWidth]),
      .data_o        (vector_fixed),
      .syndrome_o    (syndrome),
      .single_error_o(single_error),
      .double_error_o(double_error)
  );

  // Register the decoded vector and its flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      read_valid_q <= 1'b0;
      corrected_q <= 1'b0;
      uncorrectable_q <= 1'b0;
    end else begin
      read_q <= read_i;
      read_valid_q <= read_q;
      corrected_q <= read_q && single_error;
      uncorrectable_q <= read_q && double_error;
    end
  end

  // Return an uncorrectable vector as every core, so every possible holder is snooped
  always_ff @(posedge clk_i) begin
    if (read_q) begin
      vector_q <= double_error ? '1 : vector_fixed;
    end
  end

  assign read_valid_o = read_valid_q;
  assign read_vector_o = vector_q;
  assign read_corrected_o = corrected_q;
  assign read_uncorrectable_o = uncorrectable_q;

  // Free list state
  // Indices never handed out since reset come from a counter, so the list needs no sweep. Freed
  // indices go to a short ready queue when it has room and are spilled to a RAM otherwise.
  count_t                           free_q;
  count_t                           fresh_q;
  logic                             freed_q;
  index_t                           freed_index_q;
  index_t                           spill_write_q;
  index_t                           spill_read_q;
  count_t                           spill_count_q;
  logic                             fetch_q;
  index_t                           spill_rdata;
  index_t     [     ReadyDepth-1:0] ready_q;
  logic       [  ReadyPtrWidth-1:0] ready_head_q;
  logic       [  ReadyPtrWidth-1:0] ready_tail_q;
  logic       [ReadyCountWidth-1:0] ready_count_q;
  logic                             fresh_left;
  logic                             push_fetch;
  logic                             push_freed;
  logic                             push_fresh;
  ready_sum_t                       push_count;
  index_t                           first_index;
  index_t                           second_index;
  logic                             spill_write;
  logic                             fetch;

  assign fresh_left = (fresh_q != count_t'(Entries));

  // Fill the ready queue, up to two indices a cycle
  // A fetched index always has room, because the fetch was only issued with room for it. A freed
  // index must not wait behind a fetch, or a stream of frees could keep the queue empty.
  assign push_fetch = fetch_q;
  assign push_freed = freed_q &&
      (ready_sum_t'(ready_count_q) + ready_sum_t'(fetch_q) < ready_sum_t'(ReadyDepth));
  assign push_fresh = fresh_left && !(push_fetch && push_freed) &&
      (ready_sum_t'(ready_count_q) + ready_sum_t'(push_fetch) + ready_sum_t'(push_freed) <
       ready_sum_t'(ReadyDepth));
  assign push_count = ready_sum_t'(push_fetch) + ready_sum_t'(push_freed) + ready_sum_t'(push_fresh);

  always_comb begin
    if (push_fetch) begin
      first_index  = spill_rdata;
      second_index = push_freed ? freed_index_q : fresh_q[IndexWidth-1:0];
    end else if (push_freed) begin
      first_index  = freed_index_q;
      second_index = fresh_q[IndexWidth-1:0];
    end else begin
      first_index  = fresh_q[IndexWidth-1:0];
      second_index = fresh_q[IndexWidth-1:0];
    end
  end

  // Spill a freed index that finds no room
  assign spill_write = freed_q && !push_freed;

  // Fetch a spilled index while its slot in the ready queue is certain
  // Only registered state decides the fetch, so the late take does not reach the RAM address.
  assign fetch = (spill_count_q != '0) &&
      (ready_sum_t'(ready_count_q) + push_count < ready_sum_t'(ReadyDepth));

  kls_ram_1r1w #(
      .Depth(Entries),
      .Width(IndexWidth)
  ) u_spill_ram (
      .clk_i  (clk_i),
      .re_i   (fetch),
      .raddr_i(spill_read_q),
      .rdata_o(spill_rdata),
      .we_i   (spill_write),
      .waddr_i(spill_write_q),
      .wdata_i(freed_index_q)
  );

  // Store the ready indices
  always_ff @(posedge clk_i) begin
    if (push_count != '0) begin
      ready_q[ready_tail_q] <= first_index;
    end
    if (push_count == ready_sum_t'(2)) begin
      ready_q[ready_tail_q+1'b1] <= second_index;
    end
  end

  assign take_valid_o = (ready_count_q != '0);
  assign take_index_o = ready_q[ready_head_q];

  // Count and move indices
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= count_t'(Entries);
      fresh_q <= '0;
      freed_q <= 1'b0;
      freed_index_q <= '0;
      spill_write_q <= '0;
      spill_read_q <= '0;
      spill_count_q <= '0;
      fetch_q <= 1'b0;
      ready_head_q <= '0;
      ready_tail_q <= '0;
      ready_count_q <= '0;
    end else begin
      free_q  <= free_q - count_t'(take_i) + count_t'(free_i);
      fresh_q <= fresh_q + count_t'(push_fresh);
      freed_q <= free_i;
      if (free_i) begin
        freed_index_q <= free_index_i;
      end
      if (spill_write) begin
        spill_write_q <= (spill_write_q == LastIndex) ? '0 : spill_write_q + 1'b1;
      end
      if (fetch) begin
        spill_read_q <= (spill_read_q == LastIndex) ? '0 : spill_read_q + 1'b1;
      end
      spill_count_q <= spill_count_q + count_t'(spill_write) - count_t'(fetch);
      fetch_q <= fetch;
      ready_head_q <= ready_head_q + ReadyPtrWidth'(take_i);
      ready_tail_q <= ready_tail_q + ReadyPtrWidth'(push_count);
      ready_count_q <= ready_count_q + ReadyCountWidth'(push_count) - ReadyCountWidth'(take_i);
    end
  end

  assign free_count_o = free_q;

  logic unused_syndrome;
  assign unused_syndrome = ^syndrome;

`ifndef SYNTHESIS
  // Track the indices in use
  logic [Entries-1:0] in_use_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q <= '0;
    end else begin
      if (take_i && take_valid_o) begin
        assert (!in_use_q[take_index_o])
        else $error("kls_pool: index %0d handed out twice", take_index_o);
        in_use_q[take_index_o] <= 1'b1;
      end
      if (free_i) begin
        assert (in_use_q[free_index_i])
        else $error("kls_pool: index %0d freed while free", free_index_i);
        in_use_q[free_index_i] <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> take_valid_o)
  else $error("kls_pool: take with no free index ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> free_q != '0)
  else $error("kls_pool: free count underflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_i |-> take_i || free_q != count_t'(Entries))
  else $error("kls_pool: free count overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_i |-> 32'(free_index_i) < Entries)
  else $error("kls_pool: freed index %0d past the pool", free_index_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(ready_count_q) + 32'(push_count) <= ReadyDepth)
  else $error("kls_pool: ready queue overrun");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spill_count_q != '0 || fetch_q |-> ready_count_q != '0)
  else $error("kls_pool: ready queue empty while indices wait in the spill array");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(free_q) == 32'(ready_count_q) + 32'(fetch_q) + 32'(spill_count_q) + 32'(freed_q) +
      Entries - 32'(fresh_q))
  else $error("kls_pool: free count %0d disagrees with the free list", free_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {read_i, write_i, take_i, free_i}
  ))
  else $error("kls_pool: unknown enable");
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_i |-> !$isunknown(free_index_i))
  else $error("kls_pool: unknown freed index");
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> !$isunknown(write_index_i))
  else $error("kls_pool: unknown write index");
`endif

endmodule
