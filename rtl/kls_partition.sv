// Partition limits and replacement
`include "kls_types.svh"
`include "kls_core_types.svh"

module kls_partition #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type part_cfg_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input part_cfg_t part_cfg_i[Cfg.partitions],

    // Victim choice at S3, and the partition of the operation that enters S3 next
    input  logic [   kls_pkg::part_width(Cfg)-1:0]                               req_part_i,
    input  logic [   kls_pkg::part_width(Cfg)-1:0]                               next_part_i,
    input  logic [                   Cfg.ways-1:0]                               line_valid_i,
    input  logic [                   Cfg.ways-1:0][kls_pkg::part_width(Cfg)-1:0] line_part_i,
    input  logic [                   Cfg.ways-1:0]                               blocked_i,
    input  logic [Cfg.partitions*(Cfg.ways-1)-1:0]                               repl_i,
    output logic                                                                 victim_valid_o,
    output logic [    kls_pkg::way_width(Cfg)-1:0]                               victim_way_o,
    output logic [                   Cfg.ways-1:0]                               victim_onehot_o,
    output logic [                   Cfg.ways-1:0]                               stale_o,
    output logic                                                                 at_max_o,

    // Replacement update of the requesting partition
    input  logic                                   touch_valid_i,
    input  logic [    kls_pkg::way_width(Cfg)-1:0] touch_way_i,
    output logic [Cfg.partitions*(Cfg.ways-1)-1:0] repl_o,

    // Occupancy
    input  logic                                      alloc_valid_i,
    input  logic [kls_pkg::part_width(Cfg)-1:0]       alloc_part_i,
    input  logic                                      release_valid_i,
    input  logic [kls_pkg::part_width(Cfg)-1:0]       release_part_i,
    output logic [          Cfg.partitions-1:0][15:0] occupancy_o
);

  `KLS_SLICE_TYPES(Cfg)
  `KLS_CORE_TYPES(Cfg)

  localparam int unsigned Ways = Cfg.ways;
  localparam int unsigned Partitions = Cfg.partitions;
  localparam int unsigned TreeBits = Ways - 1;
  localparam int unsigned Levels = kls_pkg::way_width(Cfg);
  localparam int unsigned Nodes = 2 * Ways - 1;

  typedef logic [TreeBits-1:0] tree_t;
  typedef logic [Partitions-1:0] flags_t;

  part_cfg_t                        part_cfg          [Partitions];

  logic      [Partitions-1:0][15:0] occupancy_q;
  logic      [Partitions-1:0][15:0] occupancy_next;
  flags_t                           at_max;
  flags_t                           protected_part;
  tree_t                            tree;
  way_mask_t                        eligible;
  way_mask_t                        own_lines;
  way_mask_t                        unprotected_lines;
  way_mask_t                        candidates;
  logic      [     Nodes-1:0]       subtree_any;
  tree_t                            turn_right;
  way_mask_t                        victim_onehot;

  // Register the limits the victim choice uses
  // A configuration write then takes effect one cycle later, and the register inputs need not
  // reach S3 in the same cycle.
  way_mask_t [Partitions-1:0]       way_mask_q;
  logic      [Partitions-1:0][15:0] min_lines_q;
  logic      [Partitions-1:0][15:0] max_lines_q;

  for (genvar part = 0; part < Partitions; part++) begin : gen_cfg
    assign part_cfg[part] = part_cfg_i[part];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      way_mask_q  <= '0;
      min_lines_q <= '0;
      max_lines_q <= '0;
    end else begin
      for (int unsigned part = 0; part < Partitions; part++) begin
        way_mask_q[part]  <= part_cfg[part].way_mask;
        min_lines_q[part] <= part_cfg[part].min_lines;
        max_lines_q[part] <= part_cfg[part].max_lines;
      end
    end
  end

  // Count valid lines per partition
  // The S3 decision is registered before it reaches the counters, so the count lags the pipeline
  // by the one operation in S4.
  logic   alloc_q;
  part_t  alloc_part_q;
  logic   release_q;
  part_t  release_part_q;
  flags_t growing;
  flags_t shrinking;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= 1'b0;
      alloc_part_q <= '0;
      release_q <= 1'b0;
      release_part_q <= '0;
    end else begin
      alloc_q <= alloc_valid_i;
      alloc_part_q <= alloc_part_i;
      release_q <= release_valid_i;
      release_part_q <= release_part_i;
    end
  end

  always_comb begin
    for (int unsigned part = 0; part < Partitions; part++) begin
      logic grow;
      logic shrink;
      grow = alloc_q && alloc_part_q == part_t'(part);
      shrink = release_q && release_part_q == part_t'(part);
      occupancy_next[part] = occupancy_q[part];
      if (grow && !shrink) begin
        occupancy_next[part] = occupancy_q[part] + 16'd1;
      end else if (shrink && !grow) begin
        occupancy_next[part] = occupancy_q[part] - 16'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_next;
    end
  end

  assign occupancy_o = occupancy_q;

  // Register the limit flags for every change S4 can bring
  // The next count and the next limits give three flags per bound, one for each change that the
  // operation now in S3 can make. S3 of the next cycle picks one with the registered decision, so
  // it reads no adder or comparator and still sees its predecessor's allocation.
  flags_t full_q;
  flags_t full_if_alloc_q;
  flags_t full_if_release_q;
  flags_t protect_q;
  flags_t protect_if_alloc_q;
  flags_t protect_if_release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q               <= '1;
      full_if_alloc_q      <= '1;
      full_if_release_q    <= '0;
      protect_q            <= '1;
      protect_if_alloc_q   <= '0;
      protect_if_release_q <= '1;
    end else begin
      for (int unsigned part = 0; part < Partitions; part++) begin
        logic [16:0] count;
        logic [16:0] max_lines;
        logic [16:0] min_lines;
        count = {1'b0, occupancy_next[part]};
        max_lines = {1'b0, part_cfg[part].max_lines};
        min_lines = {1'b0, part_cfg[part].min_lines};
        full_q[part]               <= count >= max_lines;
        full_if_alloc_q[part]      <= count + 17'd1 >= max_lines;
        full_if_release_q[part]    <= count > max_lines;
        protect_q[part]            <= count <= min_lines;
        protect_if_alloc_q[part]   <= count < min_lines;
        protect_if_release_q[part] <= count <= min_lines + 17'd1;
      end
    end
  end

  // Pick the flags of the operation in S4
  always_comb begin
    for (int unsigned part = 0; part < Partitions; part++) begin
      growing[part]   = alloc_q && alloc_part_q == part_t'(part);
      shrinking[part] = release_q && release_part_q == part_t'(part);
      if (growing[part] && !shrinking[part]) begin
        at_max[part] = full_if_alloc_q[part];
        protected_part[part] = protect_if_alloc_q[part];
      end else if (shrinking[part] && !growing[part]) begin
        at_max[part] = full_if_release_q[part];
        protected_part[part] = protect_if_release_q[part];
      end else begin
        at_max[part] = full_q[part];
        protected_part[part] = protect_q[part];
      end
    end
  end

  // Register the maximum flags of the partition that enters S3 next
  // S3 then picks one of three registered flags with the registered decision of S4, instead of
  // reading the flags of every partition through the partition mux.
  logic req_full_q;
  logic req_full_if_alloc_q;
  logic req_full_if_release_q;
  logic req_growing;
  logic req_shrinking;
  logic req_at_max;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_full_q            <= 1'b1;
      req_full_if_alloc_q   <= 1'b1;
      req_full_if_release_q <= 1'b0;
    end else begin
      logic [16:0] count;
      logic [16:0] max_lines;
      count = {1'b0, occupancy_next[next_part_i]};
      max_lines = {1'b0, part_cfg[next_part_i].max_lines};
      req_full_q            <= count >= max_lines;
      req_full_if_alloc_q   <= count + 17'd1 >= max_lines;
      req_full_if_release_q <= count > max_lines;
    end
  end

  assign req_growing = alloc_q && alloc_part_q == req_part_i;
  assign req_shrinking = release_q && release_part_q == req_part_i;
  assign req_at_max = (req_growing && !req_shrinking) ? req_full_if_alloc_q :
      (req_shrinking && !req_growing) ? req_full_if_release_q : req_full_q;

  // Collect the ways this request may replace
  always_comb begin
    eligible = way_mask_q[req_part_i] & ~blocked_i;
    for (int unsigned way = 0; way < Ways; way++) begin
      own_lines[way] = line_valid_i[way] && (line_part_i[way] == req_part_i);
      unprotected_lines[way] = line_valid_i[way] &&
          (own_lines[way] || !protected_part[line_part_i[way]]);
    end
    if (req_at_max) begin
      candidates = eligible & own_lines;
    end else if ((eligible & ~line_valid_i) != '0) begin
      candidates = eligible & ~line_valid_i;
    end else begin
      candidates = eligible & unprotected_lines;
    end
  end

  // Own lines outside the mask of a partition at its maximum, for the background eviction
  assign stale_o = req_at_max ? (own_lines & ~way_mask_q[req_part_i] & ~blocked_i) : '0;

  // Flag the requesting partition at its maximum, for the lookup of a background eviction
  assign at_max_o = req_at_max;

  assign tree = repl_i[req_part_i*TreeBits+:TreeBits];

  // Mark subtrees that hold a candidate
  always_comb begin
    subtree_any = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      subtree_any[TreeBits+way] = candidates[way];
    end
    for (int node = int'(TreeBits) - 1; node >= 0; node--) begin
      subtree_any[node] = subtree_any[2*node+1] | subtree_any[2*node+2];
    end
  end

  // Turn every node away from an empty subtree
  always_comb begin
    for (int unsigned node = 0; node < TreeBits; node++) begin
      turn_right[node] = tree[node];
      if (tree[node] && !subtree_any[2*node+2]) begin
        turn_right[node] = 1'b0;
      end else if (!tree[node] && !subtree_any[2*node+1]) begin
        turn_right[node] = 1'b1;
      end
    end
  end

  // Select the way whose path follows every turn
  // All paths are checked at once rather than walked level by level, to keep the walk short.
  for (genvar way = 0; way < Ways; way++) begin : gen_path
    logic [Levels-1:0] turns_match;

    for (genvar level = 0; level < Levels; level++) begin : gen_level
      localparam int unsigned Node = (1 << level) - 1 + (way >> (Levels - level));
      localparam logic Right = 1'((way >> (Levels - 1 - level)) & 1);

      assign turns_match[level] = turn_right[Node] == Right;
    end

    assign victim_onehot[way] = &turns_match;
  end

  always_comb begin
    victim_way_o = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      if (victim_onehot[way]) begin
        victim_way_o = victim_way_o | way_t'(way);
      end
    end
  end

  assign victim_valid_o  = candidates != '0;
  assign victim_onehot_o = victim_onehot;

  // Point the tree away from the touched way
  always_comb begin
    int unsigned node;
    logic went_right;
    tree_t updated;
    updated = tree;
    node = 0;
    for (int unsigned level = 0; level < Levels; level++) begin
      went_right = touch_way_i[Levels-1-level];
      updated[node] = !went_right;
      node = 2 * node + 1 + 32'(went_right);
    end
    repl_o = repl_i;
    if (touch_valid_i) begin
      repl_o[req_part_i*TreeBits+:TreeBits] = updated;
    end
  end

`ifndef SYNTHESIS
  logic [Partitions-1:0][15:0] occupancy;

  assign occupancy = occupancy_next;

  if (Ways != (1 << Levels)) begin : gen_ways_check
    $error("kls_partition: ways must be a power of two");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_valid_o |-> candidates[victim_way_o] && !blocked_i[victim_way_o])
  else $error("kls_partition: victim way %0d is not a candidate", victim_way_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      turn_right
  ) |-> $onehot(
      victim_onehot
  ) && victim_onehot[victim_way_o])
  else $error("kls_partition: victim selection %b is not one way", victim_onehot);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_valid_o |-> victim_onehot_o == (way_mask_t'(1) << victim_way_o) &&
      (victim_onehot_o & blocked_i) == '0 && way_mask_q[req_part_i][victim_way_o])
  else $error("kls_partition: victim way %0d is blocked or outside the way mask", victim_way_o);

  for (genvar part = 0; part < Partitions; part++) begin : gen_flag_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        at_max[part] == (occupancy[part] >= max_lines_q[part]) &&
        protected_part[part] == (occupancy[part] <= min_lines_q[part]))
    else
      $error(
          "kls_partition: partition %0d limit flags %b %b disagree with occupancy %0d",
          part,
          at_max[part],
          protected_part[part],
          occupancy[part]
      );
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) req_at_max == at_max[req_part_i])
  else
    $error(
        "kls_partition: early maximum flag %b of partition %0d disagrees", req_at_max, req_part_i
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_i && !(release_valid_i && release_part_i == alloc_part_i) |->
      occupancy[alloc_part_i] < max_lines_q[alloc_part_i])
  else $error("kls_partition: partition %0d allocates past its maximum", alloc_part_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid_i && !(alloc_valid_i && release_part_i == alloc_part_i) |->
      occupancy[release_part_i] != '0)
  else $error("kls_partition: partition %0d occupancy underflow", release_part_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {alloc_valid_i, release_valid_i, touch_valid_i}
  ))
  else $error("kls_partition: unknown control input");
`endif

endmodule
