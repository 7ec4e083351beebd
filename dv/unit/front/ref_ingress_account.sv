// Ingress accounting before the ready precompute
`include "kls_types.svh"

module ref_ingress_account #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type part_cfg_t = logic,
    localparam int unsigned CountWidth = $clog2(Cfg.ingress_entries + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input  logic                                enable_i,
    input  logic                                init_done_i,
    input  part_cfg_t                           part_cfg_i [Cfg.partitions],
    output logic      [Cfg.partitions-1:0][3:0] weight_o,

    // Arrivals, grants and retirements
    input logic                                core_push_i,
    input logic [kls_pkg::part_width(Cfg)-1:0] core_part_i,
    input logic [          Cfg.partitions-1:0] core_arrive_i,
    input logic                                io_push_i,
    input logic [kls_pkg::part_width(Cfg)-1:0] io_part_i,
    input logic [          Cfg.partitions-1:0] io_arrive_i,
    input logic [          Cfg.partitions-1:0] grant_i,
    input logic [              CountWidth-1:0] free_after_i,
    input logic                                retire_valid_i,
    input logic [kls_pkg::part_width(Cfg)-1:0] retire_part_i,

    // Queue lengths, ready bits and credits
    output logic [Cfg.partitions-1:0][CountWidth-1:0] queue_count_o,
    output logic [Cfg.partitions-1:0]                 nonempty_o,
    output logic [Cfg.partitions-1:0]                 core_ready_o,
    output logic [Cfg.partitions-1:0]                 io_ready_o,
    output logic [Cfg.partitions-1:0]                 credit_o
);

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Partitions = Cfg.partitions;
  localparam int unsigned Entries = Cfg.ingress_entries;
  localparam int unsigned RequestTrackers = Cfg.trackers - 1;
  localparam int unsigned TrackerCountWidth = $clog2(Cfg.trackers + 1);
  localparam int unsigned SumWidth = 16;
  localparam int unsigned WeightWidth = 4;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [TrackerCountWidth-1:0] trk_count_t;
  typedef logic [SumWidth-1:0] sum_t;

  // Entry state
  count_t     [Partitions-1:0]                  queue_count_q;
  count_t     [Partitions-1:0]                  entry_reserved_q;
  count_t     [Partitions-1:0]                  entry_shared_q;
  count_t                                       entry_shared_total_q;
  count_t                                       entry_shared_size_q;
  part_vec_t                                    nonempty_q;
  part_vec_t                                    core_ready_q;
  part_vec_t                                    io_ready_q;
  logic                                         io_turn_q;

  // Registered configuration
  count_t     [Partitions-1:0]                  reserved_entries_q;
  count_t     [Partitions-1:0]                  max_entries_q;
  trk_count_t [Partitions-1:0]                  reserved_trackers_q;
  trk_count_t [Partitions-1:0]                  max_trackers_q;
  logic       [Partitions-1:0][WeightWidth-1:0] weights_q;

  // Departures still to be counted
  part_vec_t                                    popped_q;

  // Tracker credit state
  trk_count_t [Partitions-1:0]                  tracker_reserved_q;
  trk_count_t [Partitions-1:0]                  tracker_shared_q;
  trk_count_t                                   tracker_shared_total_q;
  trk_count_t                                   tracker_shared_size_q;
  part_vec_t                                    credit_q;

  // Entry accounting
  count_t     [Partitions-1:0]                  arrivals;
  part_vec_t                                    pop_shared;
  count_t     [Partitions-1:0]                  reserved_left;
  count_t     [Partitions-1:0]                  shared_left;
  part_vec_t                                    first_shared;
  part_vec_t                                    second_shared;
  count_t     [Partitions-1:0]                  to_shared;
  logic                                         same_part;
  logic                                         core_to_shared;
  logic                                         io_to_shared;

  // Tracker accounting
  part_vec_t                                    retire_hit;
  part_vec_t                                    retire_shared;
  trk_count_t [Partitions-1:0]                  tracker_reserved_left;
  trk_count_t [Partitions-1:0]                  tracker_shared_left;
  part_vec_t                                    takes_shared;
  trk_count_t                                   tracker_shared_base;
  logic                                         grant_to_shared;

  // Next state
  count_t     [Partitions-1:0]                  queue_count_d;
  count_t     [Partitions-1:0]                  entry_reserved_d;
  count_t     [Partitions-1:0]                  entry_shared_d;
  count_t                                       entry_shared_total_d;
  part_vec_t                                    core_ready_d;
  part_vec_t                                    io_ready_d;
  trk_count_t [Partitions-1:0]                  tracker_reserved_d;
  trk_count_t [Partitions-1:0]                  tracker_shared_d;
  trk_count_t                                   tracker_shared_total_d;
  part_vec_t                                    credit_d;
  sum_t                                         reserved_entry_sum;
  sum_t                                         reserved_tracker_sum;

  // Split arrivals between reserved and shared entries
  // A departure gives back a shared entry before a reserved one, and arrivals take reserved
  // entries first. Each departure is counted here one cycle after its grant, which keeps the
  // arbiter off the ready path and can only keep a port closed one cycle longer.
  always_comb begin
    for (int part = 0; part < Partitions; part++) begin
      arrivals[part] = count_t'(core_arrive_i[part]) + count_t'(io_arrive_i[part]);
      pop_shared[part] = popped_q[part] && (entry_shared_q[part] != '0);
      reserved_left[part] = entry_reserved_q[part] - count_t'(popped_q[part] && !pop_shared[part]);
      shared_left[part] = entry_shared_q[part] - count_t'(pop_shared[part]);
      first_shared[part] = (reserved_left[part] >= reserved_entries_q[part]);
      second_shared[part] = (reserved_left[part] + count_t'(1) >= reserved_entries_q[part]);
      to_shared[part] = count_t'(arrivals[part] != '0 && first_shared[part]) +
          count_t'(arrivals[part] == count_t'(2) && second_shared[part]);
      entry_reserved_d[part] = reserved_left[part] + arrivals[part] - to_shared[part];
      entry_shared_d[part] = shared_left[part] + to_shared[part];
      queue_count_d[part] = queue_count_q[part] - count_t'(grant_i[part]) + arrivals[part];
    end
  end

  // Total the shared entries from the two arrivals and the departure
  assign same_part = core_push_i && io_push_i && (core_part_i == io_part_i);
  assign core_to_shared = core_push_i && first_shared[core_part_i];
  assign io_to_shared = io_push_i && (same_part ? second_shared[io_part_i] : first_shared[io_part_i]);
  assign entry_shared_total_d = entry_shared_total_q + count_t'(core_to_shared) +
      count_t'(io_to_shared) - count_t'(pop_shared != '0);

  // Open the ports of each partition
  // Both channels can deliver in the cycle after a ready bit is seen. Both ports open when two
  // requests fit. When only one fits, the core port and the I/O port open in alternate cycles, so
  // the single arrival always fits and cores that keep the entries full cannot shut out I/O.
  // Entries given back this cycle count from the next one.
  //
  // A partition may take a shared entry only while it holds fewer shared entries than remain
  // free. Without this threshold the partitions served least often fill the shared entries under
  // saturation, and a heavily weighted partition runs out of queued requests.
  always_comb begin
    count_t total;
    count_t cap_room;
    count_t reserved_room;
    count_t shared_room;
    count_t usable_room;
    logic   open_ports;
    logic   one_fits;
    logic   two_fit;
    open_ports = enable_i && init_done_i;
    shared_room = (entry_shared_size_q > entry_shared_total_d) ?
        entry_shared_size_q - entry_shared_total_d : '0;
    for (int part = 0; part < Partitions; part++) begin
      total = entry_reserved_d[part] + entry_shared_d[part];
      cap_room = (max_entries_q[part] > total) ? max_entries_q[part] - total : '0;
      reserved_room = (reserved_entries_q[part] > entry_reserved_d[part]) ?
          reserved_entries_q[part] - entry_reserved_d[part] : '0;
      usable_room = (shared_room > entry_shared_d[part]) ? shared_room - entry_shared_d[part] : '0;
      one_fits = open_ports && (free_after_i != '0) && (cap_room != '0) &&
          ((reserved_room != '0) || (usable_room != '0));
      two_fit = open_ports && (free_after_i >= count_t'(2)) &&
          (cap_room >= count_t'(2)) && ((reserved_room >= count_t'(2)) ||
          (usable_room >= count_t'(2)) || ((reserved_room != '0) && (usable_room != '0)));
      core_ready_d[part] = two_fit || (one_fits && !io_turn_q);
      io_ready_d[part] = two_fit || (one_fits && io_turn_q);
    end
  end

  // Count trackers per partition, reserved ones first
  // A retirement gives back a shared tracker before a reserved one, and a grant takes a reserved
  // tracker first.
  always_comb begin
    for (int part = 0; part < Partitions; part++) begin
      retire_hit[part] = retire_valid_i && (retire_part_i == part_t'(part));
      retire_shared[part] = retire_hit[part] && (tracker_shared_q[part] != '0);
      tracker_reserved_left[part] = tracker_reserved_q[part] -
          trk_count_t'(retire_hit[part] && !retire_shared[part]);
      tracker_shared_left[part] = tracker_shared_q[part] - trk_count_t'(retire_shared[part]);
      takes_shared[part] = (tracker_reserved_left[part] >= reserved_trackers_q[part]);
      tracker_reserved_d[part] = tracker_reserved_left[part] +
          trk_count_t'(grant_i[part] && !takes_shared[part]);
      tracker_shared_d[part] = tracker_shared_left[part] +
          trk_count_t'(grant_i[part] && takes_shared[part]);
    end
  end

  assign tracker_shared_base = tracker_shared_total_q - trk_count_t'(retire_shared != '0);
  assign grant_to_shared = ((grant_i & takes_shared) != '0);
  assign tracker_shared_total_d = tracker_shared_base + trk_count_t'(grant_to_shared);

  // Grant tracker credits
  // Credits are worked out for every outcome of this cycle's grant, which then only selects one.
  always_comb begin
    logic       room_base;
    logic       room_plus;
    trk_count_t held_left;
    logic       own_reserve;
    logic       own_reserve_granted;
    logic       under_max;
    logic       under_max_granted;
    logic       credit_idle;
    logic       credit_idle_plus;
    logic       credit_granted;
    room_base = (tracker_shared_base < tracker_shared_size_q);
    room_plus = (tracker_shared_base + trk_count_t'(1) < tracker_shared_size_q);
    for (int part = 0; part < Partitions; part++) begin
      held_left = tracker_reserved_left[part] + tracker_shared_left[part];
      own_reserve = (tracker_reserved_left[part] < reserved_trackers_q[part]);
      own_reserve_granted = (tracker_reserved_left[part] + trk_count_t'(1) <
                             reserved_trackers_q[part]);
      under_max = (held_left < max_trackers_q[part]);
      under_max_granted = (held_left + trk_count_t'(1) < max_trackers_q[part]);
      credit_idle = own_reserve || (under_max && room_base);
      credit_idle_plus = own_reserve || (under_max && room_plus);
      credit_granted = takes_shared[part] ? (under_max_granted && room_plus) :
          (own_reserve_granted || (under_max_granted && room_base));
      credit_d[part] = grant_i[part] ? credit_granted :
          (grant_to_shared ? credit_idle_plus : credit_idle);
    end
  end

  // Size the shared entries and trackers
  always_comb begin
    reserved_entry_sum   = '0;
    reserved_tracker_sum = '0;
    for (int part = 0; part < Partitions; part++) begin
      reserved_entry_sum   = reserved_entry_sum + sum_t'(reserved_entries_q[part]);
      reserved_tracker_sum = reserved_tracker_sum + sum_t'(reserved_trackers_q[part]);
    end
  end

  // Register the configuration
  // The fields are taken one cycle late, which keeps the configuration wiring off the ready path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_entries_q <= '0;
      max_entries_q <= '0;
      reserved_trackers_q <= '0;
      max_trackers_q <= '0;
      weights_q <= '0;
    end else begin
      for (int part = 0; part < Partitions; part++) begin
        reserved_entries_q[part] <= count_t'(part_cfg_i[part].reserved_entries);
        max_entries_q[part] <= count_t'(part_cfg_i[part].max_entries);
        reserved_trackers_q[part] <= trk_count_t'(part_cfg_i[part].reserved_trackers);
        max_trackers_q[part] <= trk_count_t'(part_cfg_i[part].max_trackers);
        weights_q[part] <= part_cfg_i[part].weight;
      end
    end
  end

  // Update the counts, ready bits and credits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_count_q <= '0;
      entry_reserved_q <= '0;
      entry_shared_q <= '0;
      entry_shared_total_q <= '0;
      entry_shared_size_q <= '0;
      nonempty_q <= '0;
      core_ready_q <= '0;
      io_ready_q <= '0;
      io_turn_q <= 1'b0;
      tracker_reserved_q <= '0;
      tracker_shared_q <= '0;
      tracker_shared_total_q <= '0;
      tracker_shared_size_q <= '0;
      credit_q <= '0;
      popped_q <= '0;
    end else begin
      queue_count_q <= queue_count_d;
      entry_reserved_q <= entry_reserved_d;
      entry_shared_q <= entry_shared_d;
      entry_shared_total_q <= entry_shared_total_d;
      entry_shared_size_q <= (reserved_entry_sum >= sum_t'(Entries)) ?
          '0 : count_t'(sum_t'(Entries) - reserved_entry_sum);
      for (int part = 0; part < Partitions; part++) begin
        nonempty_q[part] <= (queue_count_d[part] != '0);
      end
      core_ready_q <= core_ready_d;
      io_ready_q <= io_ready_d;
      io_turn_q <= !io_turn_q;
      tracker_reserved_q <= tracker_reserved_d;
      tracker_shared_q <= tracker_shared_d;
      tracker_shared_total_q <= tracker_shared_total_d;
      tracker_shared_size_q <= (reserved_tracker_sum >= sum_t'(RequestTrackers)) ?
          '0 : trk_count_t'(sum_t'(RequestTrackers) - reserved_tracker_sum);
      credit_q <= credit_d;
      popped_q <= grant_i;
    end
  end

  // Drive the outputs
  assign weight_o = weights_q;
  assign queue_count_o = queue_count_q;
  assign nonempty_o = nonempty_q;
  assign core_ready_o = core_ready_q;
  assign io_ready_o = io_ready_q;
  assign credit_o = credit_q;

`ifndef SYNTHESIS
  for (genvar part = 0; part < Partitions; part++) begin : gen_count_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     entry_reserved_q[part] + entry_shared_q[part] ==
                     queue_count_q[part] + count_t'(popped_q[part]))
    else $error("ref_ingress_account: entry split of partition %0d differs from its queue", part);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((core_ready_q | io_ready_q) != '0) |-> $past(
      enable_i && init_done_i
  ))
  else $error("ref_ingress_account: ready before enable and init done");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   retire_valid_i |->
                   (tracker_reserved_q[retire_part_i] + tracker_shared_q[retire_part_i]) != '0)
  else $error("ref_ingress_account: retirement in partition %0d with no tracker", retire_part_i);
`endif

endmodule
