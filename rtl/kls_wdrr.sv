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
  localparam int unsigned IdleCycles = 16;
  localparam int unsigned LateCycles = 8;
  localparam int unsigned CountWidth = 4;

  typedef logic [Partitions-1:0] part_vec_t;
  typedef logic [PartWidth-1:0] part_t;
  typedef logic [BalanceWidth-1:0] balance_t;
  typedef logic [CountWidth-1:0] count_t;

  // The balance is the deficit plus one, so a partition in debt has a balance of zero.
  balance_t  [Partitions-1:0] balance_q;
  balance_t  [Partitions-1:0] balance_d;
  part_vec_t                  solvent_q;
  part_vec_t                  budget_q;
  part_vec_t                  boost_ready_q;
  part_vec_t                  fresh_q;
  count_t    [Partitions-1:0] empty_q;
  part_vec_t                  idle_wait_q;
  count_t    [Partitions-1:0] late_count_q;
  part_vec_t                  late_q;

  balance_t  [Partitions-1:0] quantum;
  balance_t  [Partitions-1:0] refilled;
  part_vec_t                  idle;
  part_vec_t                  idle_arrive;
  part_vec_t                  idle_wait_d;
  count_t    [Partitions-1:0] late_count_d;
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
      // The refill leaves at least one grant unless the balance is zero and the quantum one,
      // which is the same test as on the refilled balance but without its adder.
      refill_set[part] = request_i[part] && (solvent_q[part] || (quantum[part] != balance_t'(1)));
    end
  end

  // Search the candidate sets
  // A boost needs a free boost and no debt, or a first request of an idle partition that waited
  // too long.
  assign boost_set = request_i & fresh_q & ((boost_ready_q & solvent_q) | late_q);
  assign budget_set = request_i & budget_q;
  assign boost_pick = first_after(boost_set, above_q);
  assign budget_pick = first_after(budget_set, above_q);
  assign refill_pick = first_after(refill_set, above_q);
  assign any_pick = first_after(request_i, above_q);

  // Pick one grant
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

  // Charge the grant and refill on a new round
  // A grant taken in debt leaves the balance at zero, so the debt never exceeds one grant.
  always_comb begin
    for (int part = 0; part < Partitions; part++) begin
      balance_d[part] = new_round ? refilled[part] : balance_q[part];
      if (grant[part] && balance_d[part] != '0) begin
        balance_d[part] = balance_d[part] - balance_t'(1);
      end
    end
  end

  // Follow idle queues and the first request after them
  // The arrival cycle is the sixteenth empty one when the counter already shows fifteen.
  always_comb begin
    for (int part = 0; part < Partitions; part++) begin
      idle[part] = (empty_q[part] == count_t'(IdleCycles - 1));
      idle_arrive[part] = arrive_idle_i[part] && idle[part];
      idle_wait_d[part] = (idle_wait_q[part] && !grant[part]) || idle_arrive[part];
      late_count_d[part] = late_count_q[part];
      if (idle_arrive[part]) begin
        late_count_d[part] = count_t'(LateCycles);
      end else if (late_count_q[part] != '0) begin
        late_count_d[part] = late_count_q[part] - count_t'(1);
      end
    end
  end

  // Update deficits, pointer and boosts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '1 << 1;
      balance_q <= '{default: balance_t'(1)};
      solvent_q <= '1;
      budget_q <= '0;
      boost_ready_q <= '1;
      fresh_q <= '0;
    end else begin
      fresh_q   <= (fresh_q | arrive_idle_i) & ~grant;
      balance_q <= balance_d;
      for (int part = 0; part < Partitions; part++) begin
        solvent_q[part] <= (balance_d[part] != '0);
        budget_q[part]  <= (balance_d[part] >= balance_t'(2));
      end
      boost_ready_q <= ((new_round ? '1 : boost_ready_q) & ~(boost_grant ? grant : '0)) |
          idle_arrive;
      if (grant_valid && !boost_grant) begin
        for (int part = 0; part < Partitions; part++) begin
          above_q[part] <= ((grant & ((part_vec_t'(1) << part) - 1'b1)) != '0);
        end
      end
    end
  end

  // Count empty cycles and the wait of an idle partition's first request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q <= '{default: count_t'(IdleCycles - 1)};
      idle_wait_q <= '0;
      late_count_q <= '0;
      late_q <= '0;
    end else begin
      for (int part = 0; part < Partitions; part++) begin
        if (backlog_i[part]) begin
          empty_q[part] <= '0;
        end else if (!idle[part]) begin
          empty_q[part] <= empty_q[part] + count_t'(1);
        end
      end
      idle_wait_q  <= idle_wait_d;
      late_count_q <= late_count_d;
      for (int part = 0; part < Partitions; part++) begin
        late_q[part] <= idle_wait_d[part] && (late_count_d[part] == '0);
      end
    end
  end

  // Drive the grant
  assign grant_o = grant;
  assign grant_valid_o = grant_valid;
  assign grant_part_o = grant_part;

`ifndef SYNTHESIS
  localparam int unsigned FirstGrantLimit = LateCycles + Partitions;

  part_t       pointer_q;
  logic  [4:0] check_empty_q [Partitions];
  logic        check_wait_q  [Partitions];
  logic  [7:0] check_waited_q[Partitions];

  // Track the round-robin pointer for the mask check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else if (grant_valid && !boost_grant) begin
      pointer_q <= grant_part;
    end
  end

  // Follow each first request that finds its queue idle
  // The wait is followed only while the request stays eligible and the grant enabled, as in the
  // proof, so a request without a tracker credit is not counted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int part = 0; part < Partitions; part++) begin
        check_empty_q[part]  <= 5'(IdleCycles);
        check_wait_q[part]   <= 1'b0;
        check_waited_q[part] <= '0;
      end
    end else begin
      for (int part = 0; part < Partitions; part++) begin
        if (backlog_i[part]) begin
          check_empty_q[part] <= '0;
        end else if (check_empty_q[part] != 5'(IdleCycles)) begin
          check_empty_q[part] <= check_empty_q[part] + 1'b1;
        end
        if (check_wait_q[part] && (grant_o[part] || !enable_i || !request_i[part])) begin
          check_wait_q[part] <= 1'b0;
        end else if (!check_wait_q[part] && arrive_idle_i[part] &&
                     check_empty_q[part] >= 5'(IdleCycles - 1)) begin
          check_wait_q[part]   <= 1'b1;
          check_waited_q[part] <= '0;
        end else if (check_wait_q[part] && check_waited_q[part] != 8'hff) begin
          check_waited_q[part] <= check_waited_q[part] + 1'b1;
        end
      end
    end
  end

  for (genvar part = 0; part < Partitions; part++) begin : gen_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     check_wait_q[part] |-> 32'(check_waited_q[part]) < FirstGrantLimit)
    else
      $error(
          "kls_wdrr: idle partition %0d waited %0d cycles for its first grant",
          part,
          check_waited_q[part]
      );
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     solvent_q[part] == (balance_q[part] != '0) &&
                     budget_q[part] == (balance_q[part] >= balance_t'(2)))
    else $error("kls_wdrr: partition %0d debt flags out of step", part);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (grant_o[part] && !new_round && !budget_q[part]) |->
                     (boost_grant && (solvent_q[part] || late_q[part])))
    else $error("kls_wdrr: partition %0d granted without budget, boost or new round", part);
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
