// Paced light partitions beside a backlogged one
`include "kls_unit.svh"
`include "kls_types.svh"

module tb_wdrr_share;

  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgFull;

  `KLS_CHANNEL_TYPES(Cfg)
  `KLS_SLICE_TYPES(Cfg)
  `KLS_PORT_TYPES(Cfg)

  localparam int unsigned Partitions = Cfg.partitions;
  localparam int unsigned RequestTrackers = Cfg.trackers - 1;
  localparam int unsigned HeavyWeight = 8;
  localparam int unsigned LightWeight = 1;
  localparam int unsigned Period = 17;
  localparam int unsigned Warmup = 2_000;
  localparam int unsigned Window = 20_000;
  localparam real Tolerance = 0.03;
  localparam int unsigned IdleCycles = 16;
  localparam longint unsigned WatchdogCycles = 100_000;

  // Clock, reset and cycle count
  `KLS_UNIT_CLOCK("tb_wdrr_share", 5, WatchdogCycles)

  // Device under test
  logic          core_req_valid;
  core_req_t     core_req;
  part_vec_t     core_req_ready;
  logic          io_req_valid;
  io_req_t       io_req;
  part_vec_t     io_req_ready;
  logic          enable;
  part_cfg_t     part_cfg       [Partitions];
  logic          free_valid;
  trk_t          free_tracker;
  logic          admit_valid;
  admit_t        admit;
  logic          retire_valid;
  part_t         retire_part;
  logic          error_valid;
  kls_pkg::err_e error_code;

  kls_ingress #(
      .Cfg       (Cfg),
      .core_req_t(core_req_t),
      .io_req_t  (io_req_t),
      .part_cfg_t(part_cfg_t),
      .admit_t   (admit_t)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .core_req_valid_i(core_req_valid),
      .core_req_i      (core_req),
      .core_req_ready_o(core_req_ready),
      .io_req_valid_i  (io_req_valid),
      .io_req_i        (io_req),
      .io_req_ready_o  (io_req_ready),
      .enable_i        (enable),
      .init_done_i     (enable),
      .part_cfg_i      (part_cfg),
      .free_valid_i    (free_valid),
      .free_tracker_i  (free_tracker),
      .maint_busy_i    (1'b0),
      .pool_available_i('0),
      .admit_valid_o   (admit_valid),
      .admit_o         (admit),
      .retire_valid_i  (retire_valid),
      .retire_part_i   (retire_part),
      .error_valid_o   (error_valid),
      .error_o         (error_code)
  );

  // Check bookkeeping
  `KLS_UNIT_CASES("tb_wdrr_share", 20, cycle)

  // Traffic and tracker state
  int unsigned     pending     [     Partitions];
  int unsigned     weight      [     Partitions];
  int unsigned     held        [     Partitions];
  int unsigned     empty_run   [     Partitions];
  longint unsigned idle_since  [     Partitions] [$];
  int unsigned     idle_worst  [     Partitions];
  int unsigned     idle_count  [     Partitions];
  int unsigned     admitted    [     Partitions];
  bit              tracker_busy[RequestTrackers];
  part_t           tracker_part[RequestTrackers];
  longint unsigned tracker_due [RequestTrackers];
  int unsigned     light_next;
  int unsigned     txn_counter;
  bit              window_open;

  // Share each partition's demand by weighted max-min fairness
  // A partition whose demand is below its weighted part of what is left gets its demand, and the
  // rest is split again by weight among the others until every partition is served or capped.
  function automatic void fair_shares(input real demand[Partitions], input real capacity,
                                      output real share[Partitions]);
    bit capped[Partitions];
    real left;
    real weight_left;
    bit changed;
    left = capacity;
    for (int part = 0; part < Partitions; part++) begin
      capped[part] = 1'b0;
      share[part]  = 0.0;
    end
    do begin
      changed = 1'b0;
      weight_left = 0.0;
      for (int part = 0; part < Partitions; part++) begin
        if (!capped[part]) begin
          weight_left += real'(weight[part]);
        end
      end
      for (int part = 0; part < Partitions; part++) begin
        if (!capped[part] && demand[part] <= left * real'(weight[part]) / weight_left) begin
          capped[part] = 1'b1;
          share[part]  = demand[part];
          left -= demand[part];
          changed = 1'b1;
        end
      end
    end while (changed);
    for (int part = 0; part < Partitions; part++) begin
      if (!capped[part]) begin
        share[part] = left * real'(weight[part]) / weight_left;
      end
    end
  endfunction

  // Write the partition settings
  // Every field keeps its register reset value except the weight.
  function automatic void apply_settings();
    for (int part = 0; part < Partitions; part++) begin
      part_cfg[part] = '0;
      part_cfg[part].way_mask = '1;
      part_cfg[part].max_lines = 16'(Cfg.sets * Cfg.ways);
      part_cfg[part].reserved_trackers = 6'(2);
      part_cfg[part].max_trackers = 6'(40);
      part_cfg[part].reserved_entries = 7'(2);
      part_cfg[part].max_entries = 7'(32);
      part_cfg[part].weight = 4'(weight[part]);
      part_cfg[part].pool_quota = 11'(Cfg.pool_entries / Cfg.partitions);
      part_cfg[part].stash_permit = part_vec_t'(1) << part;
    end
  endfunction

  // Advance one cycle
  // Inputs are driven after the falling edge, and the transfers and the admission of the coming
  // rising edge are counted at once.
  task automatic step();
    int light;
    int retire_choice;
    bit core_transfer;
    bit io_transfer;
    @(negedge clk);

    // Queue the paced requests, one light partition per slot of the period
    light = int'(cycle % Period) + 1;
    if (light < Partitions) begin
      pending[light]++;
    end

    // Offer the lowest free tracker and retire the oldest due one
    free_valid   = 1'b0;
    free_tracker = '0;
    for (int tracker = RequestTrackers - 1; tracker >= 0; tracker--) begin
      if (!tracker_busy[tracker]) begin
        free_valid   = 1'b1;
        free_tracker = trk_t'(tracker);
      end
    end
    retire_choice = -1;
    for (int tracker = 0; tracker < RequestTrackers; tracker++) begin
      if (tracker_busy[tracker] && tracker_due[tracker] <= cycle &&
          (retire_choice < 0 || tracker_due[tracker] < tracker_due[retire_choice])) begin
        retire_choice = tracker;
      end
    end
    retire_valid = (retire_choice >= 0);
    retire_part = (retire_choice >= 0) ? tracker_part[retire_choice] : '0;

    // Send a waiting light request on the core port, in rotating order
    core_req_valid = 1'b0;
    core_req = '0;
    for (int offset = 0; offset < Partitions - 1 && !core_req_valid; offset++) begin
      light = 1 + int'((light_next + offset) % (Partitions - 1));
      if (pending[light] != 0 && core_req_ready[light]) begin
        core_req_valid = 1'b1;
        core_req.part = part_t'(light);
        core_req.opcode = kls_pkg::CoreReadShared;
        core_req.txn_id = txn_t'(txn_counter++);
        core_req.addr = Cfg.addr_width'({$urandom, $urandom});
        light_next = (light_next + offset + 1) % (Partitions - 1);
      end
    end

    // Keep partition 0 backlogged on the I/O port
    io_req_valid = io_req_ready[0];
    io_req = '0;
    io_req.source_part = '0;
    io_req.target_part = '0;
    io_req.opcode = kls_pkg::IoRead;
    io_req.txn_id = txn_t'(txn_counter++);
    io_req.addr = Cfg.addr_width'({$urandom, $urandom});
    #1;

    check(!error_valid, "error report without a bad opcode");
    core_transfer = core_req_valid && core_req_ready[core_req.part];
    io_transfer   = io_req_valid && io_req_ready[0];

    // Count admissions and the wait of each request that found its queue idle
    if (admit_valid) begin
      if (held[admit.part] == 0) begin
        check(1'b0, $sformatf("admission of partition %0d with nothing held", admit.part));
      end else begin
        held[admit.part]--;
      end
      if (idle_since[admit.part].size() != 0) begin
        longint unsigned since;
        since = idle_since[admit.part].pop_front();
        if (since != 0 && cycle - since > longint'(idle_worst[admit.part])) begin
          idle_worst[admit.part] = int'(cycle - since);
        end
      end
      if (window_open) begin
        admitted[admit.part]++;
      end
      tracker_busy[free_tracker] = 1'b1;
      tracker_part[free_tracker] = admit.part;
      tracker_due[free_tracker]  = cycle + longint'($urandom_range(4, 1));
    end
    if (retire_choice >= 0) begin
      tracker_busy[retire_choice] = 1'b0;
    end

    // Apply the transfers, marking those that found a queue empty for sixteen cycles
    for (int part = 0; part < Partitions; part++) begin
      bit arrived;
      arrived = (core_transfer && core_req.part == part_t'(part)) || (io_transfer && part == 0);
      if (arrived) begin
        if (held[part] == 0 && empty_run[part] >= IdleCycles) begin
          idle_since[part].push_back(cycle);
          idle_count[part]++;
        end else begin
          idle_since[part].push_back(0);
        end
      end
    end
    if (core_transfer) begin
      pending[core_req.part]--;
      held[core_req.part]++;
    end
    if (io_transfer) begin
      held[0]++;
    end
  endtask

  // Count the cycles that each queue has been empty, the arrival cycle included
  always @(posedge clk) begin
    for (int part = 0; part < Partitions; part++) begin
      if (!rst_n || u_dut.nonempty_q[part]) begin
        empty_run[part] <= rst_n ? 0 : IdleCycles;
      end else if (empty_run[part] < IdleCycles) begin
        empty_run[part] <= empty_run[part] + 1;
      end
    end
  end

  // Partition 0 backlogged at weight 8 and fifteen at weight 1 sending every 17 cycles
  task automatic case_paced_lights();
    real demand[Partitions];
    real expected[Partitions];
    real share;
    int unsigned total;
    begin_case("paced light partitions beside a backlogged one");
    for (int part = 0; part < Partitions; part++) begin
      weight[part] = (part == 0) ? HeavyWeight : LightWeight;
    end
    apply_settings();
    @(negedge clk);
    rst_n  = 1'b1;
    enable = 1'b1;
    repeat (Warmup) step();
    window_open = 1'b1;
    repeat (Window) step();
    window_open = 1'b0;

    // Expect weighted max-min shares of the admissions that the window saw
    total = 0;
    for (int part = 0; part < Partitions; part++) begin
      total += admitted[part];
      demand[part] = (part == 0) ? real'(Window) : real'(Window) / real'(Period);
    end
    fair_shares(demand, real'(total), expected);
    $display("tb_wdrr_share: %0d admissions in %0d cycles", total, Window);
    check(total > Window / 2, "too few admissions for a backlogged slice");
    for (int part = 0; part < Partitions; part++) begin
      share = real'(admitted[part]) / real'(total);
      expected[part] = expected[part] / real'(total);
      $display(
          "tb_wdrr_share: partition %0d weight %0d: %0d admissions, share %0.4f, expected %0.4f, deviation %0.2f%%, %0d idle arrivals, worst idle wait %0d cycles",
          part, weight[part], admitted[part], share, expected[part],
          100.0 * (share - expected[part]) / expected[part], idle_count[part], idle_worst[part]);
      check(
          share >= expected[part] * (1.0 - Tolerance) &&
              share <= expected[part] * (1.0 + Tolerance),
          $sformatf("partition %0d share %0.4f outside %0.4f +/- 3%%", part, share, expected[part]
          ));
    end
    end_case();
  endtask

  // Run the case
  initial begin
    enable = 1'b0;
    core_req_valid = 1'b0;
    io_req_valid = 1'b0;
    core_req = '0;
    io_req = '0;
    free_valid = 1'b0;
    free_tracker = '0;
    retire_valid = 1'b0;
    retire_part = '0;
    txn_counter = 0;
    light_next = 0;
    window_open = 1'b0;
    for (int part = 0; part < Partitions; part++) begin
      pending[part] = 0;
      held[part] = 0;
      admitted[part] = 0;
      idle_worst[part] = 0;
      idle_count[part] = 0;
    end
    for (int tracker = 0; tracker < RequestTrackers; tracker++) begin
      tracker_busy[tracker] = 1'b0;
    end
    repeat (3) @(negedge clk);
    case_paced_lights();
    `KLS_UNIT_VERDICT("tb_wdrr_share")
  end

endmodule
