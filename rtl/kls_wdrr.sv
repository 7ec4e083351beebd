// Partition arbiter
module kls_wdrr #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    localparam int unsigned Partitions = Cfg.partitions,
    localparam int unsigned PartWidth = kls_pkg::part_width(Cfg),
    localparam int unsigned WeightWidth = 4
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   enable_i,
    input  logic [Partitions-1:0]                  request_i,
    input  logic [Partitions-1:0]                  backlog_i,
    input  logic [Partitions-1:0]                  arrive_idle_i,
    input  logic [Partitions-1:0][WeightWidth-1:0] weight_i,
    output logic                                   grant_valid_o,
    output logic [Partitions-1:0]                  grant_o,
    output logic [ PartWidth-1:0]                  grant_part_o
);

  localparam int unsigned BalanceWidth = WeightWidth + 2;

  typedef logic [Partitions-1:0] part_vec_t;
  typedef logic [PartWidth-1:0] part_t;
  typedef logic [BalanceWidth-1:0] balance_t;

  // The balance is the deficit plus one, so a boost can take a partition one grant into debt.
  balance_t  [Partitions-1:0] balance_q;
  part_vec_t                  boost_ready_q;
  part_vec_t                  fresh_q;

  balance_t  [Partitions-1:0] quantum;
  balance_t  [Partitions-1:0] refilled;
  part_vec_t                  nonzero;
  part_vec_t                  budget_set;
  part_vec_t                  refill_set;
  part_vec_t                  boost_set;
  part_vec_t                  above_q;
  part_vec_t                  boost_pick;
  part_vec_t                  budget_pick;
  part_vec_t                  refill_pick;
  part_vec_t                  any_pick;
  part_vec_t                  grant;

  logic                       grant_valid;
  part_t                      grant_part;
  logic                       boost_grant;
  logic                       new_round;

  // Pick the nearest set bit after the pointer, the pointer itself last
  // The mask of partitions above the pointer is kept in flops, so the pick is two fixed-priority
  // searches and no rotation.
  function automatic part_vec_t lowest(part_vec_t set);
    part_vec_t result;
    logic      seen;
    result = '0;
    seen   = 1'b0;
    for (int part = 0; part < Partitions; part++) begin
      result[part] = set[part] && !seen;
      seen = seen || set[part];
    end
    return result;
  endfunction

  function automatic part_vec_t first_after(part_vec_t set, part_vec_t above);
    return ((set & above) != '0) ? lowest(set & above) : lowest(set);
  endfunction

  // Refill every deficit by its quantum
  // A weight of zero counts as one. A backlogged partition keeps up to two quanta, so a turn lost
  // while it had no tracker credit is made up later. A partition with an empty queue keeps one.
  always_comb begin
    balance_t limit;
    balance_t sum;
    for (int part = 0; part < Partitions; part++) begin
      quantum[part] = (weight_i[part] == '0) ? balance_t'(1) : balance_t'(weight_i[part]);
      limit = (backlog_i[part] ? (quantum[part] << 1) : quantum[part]) + balance_t'(1);
      sum = balance_q[part] + quantum[part];
      refilled[part] = (sum > limit) ? limit : sum;
      nonzero[part] = (balance_q[part] != '0);
      budget_set[part] = request_i[part] && (balance_q[part] >= balance_t'(2));
      // The refill leaves at least one grant unless the balance is zero and the quantum one,
      // which is the same test as on the refilled balance but without its adder.
      refill_set[part] = request_i[part] && ((balance_q[part] != '0) ||
                                             (quantum[part] != balance_t'(1)));
    end
  end

  // Search the candidate sets
  assign boost_set = fresh_q & request_i & boost_ready_q & nonzero;
  assign boost_pick = first_after(boost_set, above_q);
  assign budget_pick = first_after(budget_set, above_q);
  assign refill_pick = first_after(refill_set, above_q);
  assign any_pick = first_after(request_i, above_q);

  // Pick one grant
  // A partition whose queue was empty goes first, once per round, and pays for it from its
  // deficit.
  always_comb begin
    grant = '0;
    boost_grant = 1'b0;
    new_round = 1'b0;
    if (enable_i) begin
      if (boost_set != '0) begin
        grant = boost_pick;
        boost_grant = 1'b1;
      end else if (budget_set != '0) begin
        grant = budget_pick;
      end else if (refill_set != '0) begin
        grant = refill_pick;
        new_round = 1'b1;
      end else if (request_i != '0) begin
        grant = any_pick;
        new_round = 1'b1;
      end
    end
  end

  assign grant_valid = (grant != '0);

  // Encode the granted partition
  always_comb begin
    grant_part = '0;
    for (int part = 0; part < Partitions; part++) begin
      grant_part = grant_part | (grant[part] ? part_t'(part) : '0);
    end
  end

  // Update deficits, pointer and boosts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '1 << 1;
      balance_q <= '{default: balance_t'(1)};
      boost_ready_q <= '1;
      fresh_q <= '0;
    end else begin
      fresh_q <= (fresh_q | arrive_idle_i) & ~grant_o;
      if (new_round) begin
        for (int part = 0; part < Partitions; part++) begin
          balance_q[part] <= grant_o[part] ? refilled[part] - balance_t'(1) : refilled[part];
        end
        boost_ready_q <= '1;
      end else if (grant_valid) begin
        balance_q[grant_part] <= balance_q[grant_part] - balance_t'(1);
      end
      if (boost_grant) begin
        boost_ready_q[grant_part] <= 1'b0;
      end
      if (grant_valid && !boost_grant) begin
        for (int part = 0; part < Partitions; part++) begin
          above_q[part] <= ((grant & ((part_vec_t'(1) << part) - 1'b1)) != '0);
        end
      end
    end
  end

  // Drive the grant
  assign grant_o = grant;
  assign grant_valid_o = grant_valid;
  assign grant_part_o = grant_part;

`ifndef SYNTHESIS
  part_t pointer_q;

  // Track the round-robin pointer for the mask check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else if (grant_valid && !boost_grant) begin
      pointer_q <= grant_part;
    end
  end

  for (genvar part = 0; part < Partitions; part++) begin : gen_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     grant_o[part] |-> (balance_q[part] != '0 || new_round))
    else $error("kls_wdrr: partition %0d granted two grants into debt", part);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_o |-> request_i[grant_part_o])
  else $error("kls_wdrr: grant to a partition without a request");
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_o |-> enable_i)
  else $error("kls_wdrr: grant while disabled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (enable_i && request_i != '0) |-> grant_valid_o)
  else $error("kls_wdrr: request waiting with no grant");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o))
  else $error("kls_wdrr: more than one grant");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   above_q == ~((part_vec_t'(2) << pointer_q) - 1'b1))
  else $error("kls_wdrr: pointer mask out of step");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (request_i & ~backlog_i) == '0)
  else $error("kls_wdrr: request from an empty queue");
`endif

endmodule
