// Idle partition grant proof
module kls_formal_wdrr #(
    parameter bit Idle = 1'b1,
    parameter int unsigned Bound = 16,
    parameter bit Reach = 1'b0,
    parameter bit FixedWeights = 1'b0,
    localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    localparam int unsigned Partitions = Cfg.partitions,
    localparam int unsigned PartWidth = kls_pkg::part_width(Cfg),
    localparam int unsigned IdleCycles = 16
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic [Partitions-1:0]      request_i,
    input logic [Partitions-1:0]      backlog_i,
    input logic [Partitions-1:0]      arrive_idle_i,
    input logic [Partitions-1:0][3:0] weight_i
);

  logic                  grant_valid;
  logic [Partitions-1:0] grant;
  logic [ PartWidth-1:0] grant_part;

  kls_wdrr #(
      .Cfg(Cfg)
  ) u_wdrr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (1'b1),
      .request_i    (request_i),
      .backlog_i    (backlog_i),
      .arrive_idle_i(arrive_idle_i),
      .weight_i     (weight_i),
      .grant_valid_o(grant_valid),
      .grant_o      (grant),
      .grant_part_o (grant_part)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Keep the last cycle's queue events
  logic [Partitions-1:0] backlog_q;
  logic [Partitions-1:0] arrive_q;
  logic [Partitions-1:0] grant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backlog_q <= '0;
      arrive_q  <= '0;
      grant_q   <= '0;
    end else begin
      backlog_q <= backlog_i;
      arrive_q  <= arrive_idle_i;
      grant_q   <= grant;
    end
  end

  // Follow one partition, any partition, from a request that finds its queue empty
  // Reset counts as empty, as in the ingress. The arrival cycle is the last empty one.
  logic [PartWidth-1:0] part;
  logic [          4:0] empty_q;
  logic                 followed;
  logic                 waiting_q;
  logic [          7:0] waited_q;

  always_ff @(posedge clk_i) part <= part;

  assign followed = arrive_idle_i[part] && ((empty_q >= 5'(IdleCycles - 1)) == Idle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q <= 5'(IdleCycles);
    end else if (backlog_i[part]) begin
      empty_q <= '0;
    end else if (empty_q != 5'(IdleCycles)) begin
      empty_q <= empty_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      waited_q  <= '0;
    end else if (waiting_q && grant[part]) begin
      waiting_q <= 1'b0;
    end else if (!waiting_q && followed) begin
      waiting_q <= 1'b1;
      waited_q  <= '0;
    end else if (waiting_q && waited_q != 8'hff) begin
      waited_q <= waited_q + 1'b1;
    end
  end

  // Keep the queues as the ingress drives them
  // Only a queue with entries requests, an empty queue is the one that sees an arrival, a queue
  // fills only after an arrival and empties only after a grant, and the followed request stays
  // eligible until its grant. Weights are free and may change in any cycle unless held.
  always_comb begin
    if (rst_ni) begin
      assume ((request_i & ~backlog_i) == '0);
      assume ((arrive_idle_i & backlog_i) == '0);
      assume ((backlog_i & ~backlog_q & ~arrive_q) == '0);
      assume ((arrive_q & ~backlog_i) == '0);
      assume ((backlog_q & ~backlog_i & ~grant_q) == '0);
      if (waiting_q) begin
        assume (request_i[part]);
      end
    end
  end

  // Hold the weights of the fairness target, 4:2:1:1, where asked
  always_comb begin
    if (FixedWeights) begin
      assume (weight_i == {4'd1, 4'd1, 4'd2, 4'd4});
    end
  end

  // Check the wait, or reach a wait of the bound
  always_comb begin
    if (rst_ni) begin
      if (Reach) begin
        cover (waiting_q && 32'(waited_q) == Bound);
      end else begin
        assert (32'(waited_q) < Bound);
      end
    end
  end

endmodule
