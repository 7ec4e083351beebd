// Sharer pool credits and quotas
module kls_pool_credit #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    localparam int unsigned PartWidth = kls_pkg::part_width(Cfg),
    localparam int unsigned CountWidth = 11
) (
    input logic clk_i,
    input logic rst_ni,

    // Quota of each partition, from PART_QUOTAS.POOL
    input logic [Cfg.partitions-1:0][CountWidth-1:0] quota_i,

    // Credit request at admission
    output logic [Cfg.partitions-1:0] available_o,
    input  logic                      request_i,
    input  logic [     PartWidth-1:0] request_part_i,
    output logic                      grant_o,

    // Credit and entry events
    input logic                 return_i,
    input logic [PartWidth-1:0] return_part_i,
    input logic                 convert_i,
    input logic [PartWidth-1:0] convert_part_i,
    input logic                 free_i,
    input logic [PartWidth-1:0] free_part_i,

    // Entries held, for POOL_USED
    output logic [Cfg.partitions-1:0][CountWidth-1:0] held_o
);

  localparam int unsigned Partitions = Cfg.partitions;
  localparam int unsigned Entries = Cfg.pool_entries;
  localparam int unsigned SumWidth = CountWidth + 1;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [SumWidth-1:0] sum_t;
  typedef logic [Partitions-1:0] part_vec_t;

  if (Entries >= (1 << CountWidth)) begin : gen_size_check
    $error("kls_pool_credit: %0d entries do not fit the %0d-bit counters", Entries, CountWidth);
  end

  count_t    [Partitions-1:0] quota_q;
  count_t    [Partitions-1:0] held_q;
  count_t    [Partitions-1:0] outstanding_q;
  count_t    [Partitions-1:0] held_d;
  count_t    [Partitions-1:0] outstanding_d;
  count_t                     spare_q;
  sum_t                       spare_base;
  part_vec_t                  available_q;
  part_vec_t                  available_d;
  part_vec_t                  granted;
  part_vec_t                  returned;
  part_vec_t                  converted;
  part_vec_t                  freed;

  // Grant from the registered bit
  assign grant_o = request_i && available_q[request_part_i];

  // Decode the events by partition
  always_comb begin
    for (int part = 0; part < Partitions; part++) begin
      granted[part]   = grant_o && (request_part_i == PartWidth'(part));
      returned[part]  = return_i && (return_part_i == PartWidth'(part));
      converted[part] = convert_i && (convert_part_i == PartWidth'(part));
      freed[part]     = free_i && (free_part_i == PartWidth'(part));
    end
  end

  // Count spare entries, the free entries that no credit claims
  // A conversion takes a free entry and ends a credit together, so it leaves the spare count as
  // it is.
  assign spare_base = sum_t'(spare_q) + sum_t'(return_i) + sum_t'(free_i);

  // Register the events and add them to the counters a cycle later
  // The events come late from the tag pipeline, so they go straight into flops, and the counts
  // are the registered counts plus the events of the last cycle.
  part_vec_t                  granted_q;
  part_vec_t                  returned_q;
  part_vec_t                  converted_q;
  part_vec_t                  freed_q;
  count_t    [Partitions-1:0] held_now;
  count_t    [Partitions-1:0] outstanding_now;

  always_comb begin
    for (int part = 0; part < Partitions; part++) begin
      held_now[part] = held_q[part] + count_t'(converted_q[part]) - count_t'(freed_q[part]);
      outstanding_now[part] = outstanding_q[part] + count_t'(granted_q[part]) -
          count_t'(returned_q[part]) - count_t'(converted_q[part]);
    end
  end

  assign held_d = held_now;
  assign outstanding_d = outstanding_now;

  // Work out next cycle's credit bits for both outcomes of this cycle's grant
  // The use of the partition is compared with its quota for every count of the returns and frees
  // ahead of them, for the same reason.
  always_comb begin
    sum_t       use_total;
    logic [3:0] below;
    logic       room_idle;
    logic       room_granted;
    for (int part = 0; part < Partitions; part++) begin
      use_total = sum_t'(held_now[part]) + sum_t'(outstanding_now[part]);
      for (int step = 0; step < 4; step++) begin
        below[step] = use_total + sum_t'(1) - sum_t'(step) < sum_t'(quota_q[part]);
      end
      case ({
        returned[part], freed[part]
      })
        2'b00: begin
          room_idle = below[1];
          room_granted = below[0];
        end
        2'b11: begin
          room_idle = below[3];
          room_granted = below[2];
        end
        default: begin
          room_idle = below[2];
          room_granted = below[1];
        end
      endcase
      available_d[part] = (granted[part] ? room_granted : room_idle) &&
          (grant_o ? (spare_base > sum_t'(1)) : (spare_base != '0));
    end
  end

  // Register quotas, counters and credit bits
  // Quotas are taken a cycle late to keep the register wiring off the credit path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quota_q <= '0;
      held_q <= '0;
      outstanding_q <= '0;
      granted_q <= '0;
      returned_q <= '0;
      converted_q <= '0;
      freed_q <= '0;
      spare_q <= count_t'(Entries);
      available_q <= '0;
    end else begin
      quota_q <= quota_i;
      held_q <= held_d;
      outstanding_q <= outstanding_d;
      granted_q <= granted;
      returned_q <= returned;
      converted_q <= converted;
      freed_q <= freed;
      spare_q <= count_t'(spare_base - sum_t'(grant_o));
      available_q <= available_d;
    end
  end

  assign available_o = available_q;
  assign held_o = held_now;

`ifndef SYNTHESIS
  logic   [Partitions-1:0][31:0] use_now;
  logic   [Partitions-1:0][31:0] use_last_q;
  count_t [Partitions-1:0]       quota_last_q;
  count_t [Partitions-1:0]       quota_before_q;
  logic   [          31:0]       outstanding_total;
  logic   [          31:0]       held_total;

  // Sum the counters
  always_comb begin
    outstanding_total = '0;
    held_total = '0;
    for (int part = 0; part < Partitions; part++) begin
      use_now[part] = 32'(held_now[part]) + 32'(outstanding_now[part]);
      outstanding_total += 32'(outstanding_now[part]);
      held_total += 32'(held_now[part]);
    end
  end

  // Keep the last two quotas and the last use
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_last_q <= '0;
      quota_last_q <= '0;
      quota_before_q <= '0;
    end else begin
      use_last_q <= use_now;
      quota_last_q <= quota_q;
      quota_before_q <= quota_last_q;
    end
  end

  for (genvar part = 0; part < Partitions; part++) begin : gen_part_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        granted[part] |-> use_now[part] < 32'(quota_last_q[part]))
    else $error("kls_pool_credit: partition %0d granted a credit at its quota", part);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        returned[part] || converted[part] |->
        32'(outstanding_now[part]) >= 32'(returned[part]) + 32'(converted[part]))
    else $error("kls_pool_credit: partition %0d returned a credit it does not hold", part);
    assert property (@(posedge clk_i) disable iff (!rst_ni) freed[part] |-> held_now[part] != '0)
    else $error("kls_pool_credit: partition %0d freed an entry it does not hold", part);

    // Check the quota once it has been steady for the two cycles a grant takes to see it
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        quota_last_q[part] == quota_q[part] && quota_before_q[part] == quota_q[part] &&
        use_now[part] > use_last_q[part] |-> use_now[part] <= 32'(quota_q[part]))
    else $error("kls_pool_credit: partition %0d holds more than its quota", part);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_o |-> spare_q != '0)
  else $error("kls_pool_credit: credit granted with no spare entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(spare_q) + outstanding_total + held_total == Entries)
  else
    $error(
        "kls_pool_credit: spare %0d, credits %0d and held %0d do not make the pool",
        spare_q,
        outstanding_total,
        held_total
    );
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_total <= Entries - held_total)
  else
    $error(
        "kls_pool_credit: %0d credits for %0d free entries", outstanding_total, Entries - held_total
    );
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {request_i, return_i, convert_i, free_i}
  ))
  else $error("kls_pool_credit: unknown event");
`endif

endmodule
