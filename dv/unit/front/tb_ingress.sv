// Ingress testbench
`include "kls_unit.svh"
`include "kls_types.svh"

module tb_ingress #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall
);

  `KLS_CHANNEL_TYPES(Cfg)
  `KLS_SLICE_TYPES(Cfg)
  `KLS_PORT_TYPES(Cfg)

  localparam int unsigned Partitions = Cfg.partitions;
  localparam int unsigned Entries = Cfg.ingress_entries;
  localparam int unsigned RequestTrackers = Cfg.trackers - 1;
  localparam longint unsigned WatchdogCycles = 400_000;
  localparam int unsigned FairnessWarmup = 2_000;
  localparam int unsigned FairnessWindow = 20_000;
  localparam real FairnessTolerance = 0.03;
  localparam int unsigned IdleGrantLimit = 16;
  localparam int unsigned BoostGrantLimit = 3;
  localparam int unsigned GuaranteeCycles = 3;
  localparam int unsigned SaturatingParts = 4;

  // One expected admission
  typedef struct {
    admit_t          admit;
    longint unsigned accepted;
  } expect_t;

  // Configuration of one partition, as the registers give it
  typedef struct {
    int unsigned reserved_entries;
    int unsigned max_entries;
    int unsigned reserved_trackers;
    int unsigned max_trackers;
    int unsigned weight;
  } part_setting_t;

  // Clock, reset and cycle count
  `KLS_UNIT_CLOCK("tb_ingress", 5, WatchdogCycles)

  // Device under test
  logic          core_req_valid;
  core_req_t     core_req;
  part_vec_t     core_req_ready;
  logic          io_req_valid;
  io_req_t       io_req;
  part_vec_t     io_req_ready;
  logic          enable;
  logic          init_done;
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
      .init_done_i     (init_done),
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
  `KLS_UNIT_CASES("tb_ingress", 20, cycle)

  // Traffic knobs
  part_vec_t       core_flood;
  part_vec_t       io_flood;
  int unsigned     core_percent;
  int unsigned     io_percent;
  int unsigned     bad_percent;
  bit              force_valid;
  int unsigned     single_pending       [     Partitions];

  // Tracker model knobs
  bit              hold_trackers;
  int unsigned     latency_min;
  int unsigned     latency_max;
  int unsigned     free_block_percent;
  int unsigned     manual_retire        [     Partitions];

  // Tracker model state
  bit              tracker_busy         [RequestTrackers];
  part_t           tracker_part         [RequestTrackers];
  longint unsigned tracker_due          [RequestTrackers];

  // Reference state
  part_setting_t   setting              [     Partitions];
  expect_t         expected             [     Partitions] [$];
  int unsigned     accepted             [     Partitions];
  int unsigned     admitted             [     Partitions];
  int unsigned     window_admitted      [     Partitions];
  bit              window_open;
  int unsigned     cap_limit            [     Partitions];
  int unsigned     peak_held            [     Partitions];
  int unsigned     latency_worst        [     Partitions];
  longint unsigned latency_sum          [     Partitions];
  int unsigned     latency_count        [     Partitions];
  int unsigned     starved              [     Partitions];
  bit              guarantee_check;
  bit              bad_last_cycle;
  part_vec_t       core_only_last;
  part_vec_t       io_only_last;
  int unsigned     bad_cycles;
  int unsigned     error_pulses;
  logic            ports_open;
  int unsigned     txn_counter;
  int unsigned     pair_cycles;
  int unsigned     same_part_pairs;
  int unsigned     resets_under_traffic;

  // Ports may be open in a cycle only if enable and init done were both high at its first edge
  always @(posedge clk) begin
    ports_open <= enable && init_done;
  end

  // Write the settings to the configuration port
  // Fields that the ingress does not read keep the register reset values.
  function automatic void apply_settings();
    for (int part = 0; part < Partitions; part++) begin
      part_cfg[part] = '0;
      part_cfg[part].way_mask = '1;
      part_cfg[part].max_lines = 16'(Cfg.sets * Cfg.ways);
      part_cfg[part].reserved_trackers = 6'(setting[part].reserved_trackers);
      part_cfg[part].max_trackers = 6'(setting[part].max_trackers);
      part_cfg[part].reserved_entries = 7'(setting[part].reserved_entries);
      part_cfg[part].max_entries = 7'(setting[part].max_entries);
      part_cfg[part].weight = 4'(setting[part].weight);
      part_cfg[part].pool_quota = 11'(Cfg.pool_entries / Cfg.partitions);
      part_cfg[part].stash_permit = part_vec_t'(1) << part;
    end
  endfunction

  // Load the register reset values
  function automatic void default_settings();
    for (int part = 0; part < Partitions; part++) begin
      setting[part] = '{
          reserved_entries: 2,
          max_entries: 32,
          reserved_trackers: 2,
          max_trackers: 40,
          weight: 1
      };
      cap_limit[part] = 32;
    end
    apply_settings();
  endfunction

  // Clear the traffic and the reference
  function automatic void clear_traffic();
    core_flood = '0;
    io_flood = '0;
    core_percent = 100;
    io_percent = 100;
    bad_percent = 0;
    force_valid = 1'b0;
    hold_trackers = 1'b0;
    latency_min = 1;
    latency_max = 4;
    free_block_percent = 0;
    guarantee_check = 1'b1;
    window_open = 1'b0;
    for (int part = 0; part < Partitions; part++) begin
      single_pending[part] = 0;
      manual_retire[part]  = 0;
      expected[part].delete();
      accepted[part] = 0;
      admitted[part] = 0;
      window_admitted[part] = 0;
      peak_held[part] = 0;
      latency_worst[part] = 0;
      latency_sum[part] = 0;
      latency_count[part] = 0;
      starved[part] = 0;
    end
    for (int tracker = 0; tracker < RequestTrackers; tracker++) begin
      tracker_busy[tracker] = 1'b0;
    end
    bad_last_cycle = 1'b0;
    core_only_last = '0;
    io_only_last = '0;
    bad_cycles = 0;
    error_pulses = 0;
  endfunction

  // Reset the device, leaving the ports closed
  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    enable = 1'b0;
    init_done = 1'b0;
    core_req_valid = 1'b0;
    io_req_valid = 1'b0;
    free_valid = 1'b0;
    retire_valid = 1'b0;
    clear_traffic();
    repeat (3) @(negedge clk);
    #1;
    check(core_req_ready == '0 && io_req_ready == '0 && !admit_valid && !error_valid,
          "outputs active in reset");
    rst_n = 1'b1;
  endtask

  // Open the ports and wait for the ready bits
  task automatic open_ports();
    enable = 1'b1;
    init_done = 1'b1;
    repeat (2) step();
  endtask

  // Expected admission of a core request
  function automatic admit_t expect_core(core_req_t request);
    admit_t result;
    result = '0;
    case (request.opcode)
      kls_pkg::CoreReadShared: result.op = kls_pkg::ReqReadShared;
      kls_pkg::CoreReadUnique: result.op = kls_pkg::ReqReadUnique;
      kls_pkg::CoreCleanUnique: result.op = kls_pkg::ReqCleanUnique;
      kls_pkg::CoreWriteBack: result.op = kls_pkg::ReqWriteBack;
      default: result.op = kls_pkg::ReqEvict;
    endcase
    result.addr = request.addr[Cfg.addr_width-1:kls_pkg::LineOffsetWidth];
    result.core = request.core;
    result.part = request.part;
    result.target_part = request.part;
    result.txn_id = request.txn_id;
    return result;
  endfunction

  // Expected admission of an I/O request
  function automatic admit_t expect_io(io_req_t request);
    admit_t result;
    result = '0;
    result.op = (request.opcode == kls_pkg::IoWrite) ? kls_pkg::ReqIoWrite : kls_pkg::ReqIoRead;
    result.addr = request.addr[Cfg.addr_width-1:kls_pkg::LineOffsetWidth];
    result.part = request.source_part;
    result.target_part = request.target_part;
    result.target_core_valid = request.target_core_valid;
    result.target_core = request.target_core;
    result.txn_id = request.txn_id;
    return result;
  endfunction

  // Pick a partition from a set, at random
  function automatic int pick_part(part_vec_t candidates);
    int count;
    int choice;
    count = $countones(candidates);
    if (count == 0) begin
      return -1;
    end
    choice = $urandom_range(count - 1);
    for (int part = 0; part < Partitions; part++) begin
      if (candidates[part]) begin
        if (choice == 0) begin
          return part;
        end
        choice--;
      end
    end
    return -1;
  endfunction

  // Random request payloads
  function automatic core_req_t random_core(int part, bit bad);
    core_req_t request;
    request.txn_id = txn_t'(txn_counter++);
    request.part = part_t'(part);
    request.core = core_t'($urandom);
    request.addr = Cfg.addr_width'({$urandom, $urandom});
    request.opcode = bad ? kls_pkg::core_op_e'(3'($urandom_range(7, 5))) :
        kls_pkg::core_op_e'(3'($urandom_range(4, 0)));
    return request;
  endfunction

  function automatic io_req_t random_io(int part, bit bad);
    io_req_t request;
    request.txn_id = txn_t'(txn_counter++);
    request.target_core = core_t'($urandom);
    request.target_core_valid = 1'($urandom);
    request.target_part = part_t'($urandom);
    request.source_part = part_t'(part);
    request.addr = Cfg.addr_width'({$urandom, $urandom});
    request.opcode = bad ? kls_pkg::io_op_e'(2'($urandom_range(3, 2))) :
        kls_pkg::io_op_e'(2'($urandom_range(1, 0)));
    return request;
  endfunction

  // Held requests of a partition, the staged one included
  function automatic int unsigned held(int part);
    return accepted[part] - admitted[part];
  endfunction

  // Advance one cycle
  // Inputs are driven after the falling edge, and the transfers of the coming rising edge are
  // applied to the reference at once.
  task automatic step();
    int          core_choice;
    int          io_choice;
    int          retire_choice;
    bit          core_bad;
    bit          io_bad;
    bit          core_transfer;
    bit          io_transfer;
    part_vec_t   core_candidates;
    part_vec_t   io_candidates;
    part_vec_t   single_set;
    int unsigned total_held;
    expect_t     entry;
    @(negedge clk);

    // Offer the lowest free tracker
    free_valid   = 1'b0;
    free_tracker = '0;
    for (int tracker = RequestTrackers - 1; tracker >= 0; tracker--) begin
      if (!tracker_busy[tracker]) begin
        free_valid   = 1'b1;
        free_tracker = trk_t'(tracker);
      end
    end
    if ($urandom_range(99) < free_block_percent) begin
      free_valid = 1'b0;
    end

    // Retire at most one tracker, a manual one first
    retire_choice = -1;
    for (int tracker = 0; tracker < RequestTrackers && retire_choice < 0; tracker++) begin
      if (tracker_busy[tracker] && manual_retire[tracker_part[tracker]] != 0) begin
        retire_choice = tracker;
        manual_retire[tracker_part[tracker]]--;
      end
    end
    if (retire_choice < 0 && !hold_trackers) begin
      for (int tracker = 0; tracker < RequestTrackers; tracker++) begin
        if (tracker_busy[tracker] && tracker_due[tracker] <= cycle &&
            (retire_choice < 0 || tracker_due[tracker] < tracker_due[retire_choice])) begin
          retire_choice = tracker;
        end
      end
    end
    retire_valid = (retire_choice >= 0);
    retire_part  = (retire_choice >= 0) ? tracker_part[retire_choice] : '0;

    // Choose the core request, single requests first
    single_set   = '0;
    for (int part = 0; part < Partitions; part++) begin
      single_set[part] = (single_pending[part] != 0);
    end
    core_choice = pick_part(single_set & (force_valid ? '1 : core_req_ready));
    if (core_choice < 0 && $urandom_range(99) < core_percent) begin
      core_candidates = core_flood & (force_valid ? '1 : core_req_ready);
      core_choice = pick_part(core_candidates);
    end
    core_bad = ($urandom_range(99) < bad_percent);
    core_req_valid = (core_choice >= 0);
    core_req = random_core((core_choice >= 0) ? core_choice : 0, core_bad);

    // Choose the I/O request
    io_choice = -1;
    if ($urandom_range(99) < io_percent) begin
      io_candidates = io_flood & (force_valid ? '1 : io_req_ready);
      io_choice = pick_part(io_candidates);
    end
    io_bad = ($urandom_range(99) < bad_percent);
    io_req_valid = (io_choice >= 0);
    io_req = random_io((io_choice >= 0) ? io_choice : 0, io_bad);
    #1;

    // Check the port rules
    check(!admit_valid || free_valid, "admission without a free tracker");
    check(ports_open || (core_req_ready == '0 && io_req_ready == '0),
          "ready while the ports are closed");
    // A partition with room for one request opens its two ports in turn
    check((core_req_ready & ~io_req_ready & core_only_last) == '0,
          "core port alone open in two cycles in a row");
    check((io_req_ready & ~core_req_ready & io_only_last) == '0,
          "I/O port alone open in two cycles in a row");
    core_only_last = core_req_ready & ~io_req_ready;
    io_only_last   = io_req_ready & ~core_req_ready;
    check(error_valid == bad_last_cycle, $sformatf(
          "error pulse %b, expected %b", error_valid, bad_last_cycle));
    if (error_valid) begin
      error_pulses++;
      check(error_code == kls_pkg::ErrBadOpcode, "error code is not ErrBadOpcode");
    end

    // Apply the transfers
    core_transfer = core_req_valid && core_req_ready[core_req.part];
    io_transfer = io_req_valid && io_req_ready[io_req.source_part];
    bad_last_cycle = (core_transfer && core_bad) || (io_transfer && io_bad);
    pair_cycles += int'(core_transfer && io_transfer);
    same_part_pairs += int'(core_transfer && io_transfer && core_req.part == io_req.source_part);
    bad_cycles += int'(bad_last_cycle);
    if (core_transfer && single_pending[core_req.part] != 0) begin
      single_pending[core_req.part]--;
    end
    if (core_transfer && !core_bad) begin
      entry.admit = expect_core(core_req);
      entry.accepted = cycle;
      expected[core_req.part].push_back(entry);
      accepted[core_req.part]++;
    end
    if (io_transfer && !io_bad) begin
      entry.admit = expect_io(io_req);
      entry.accepted = cycle;
      expected[io_req.source_part].push_back(entry);
      accepted[io_req.source_part]++;
    end

    // Compare the admission with the oldest request of its partition
    if (admit_valid) begin
      check(admit.tracker == free_tracker, "admitted to a tracker other than the free one");
      if (expected[admit.part].size() == 0) begin
        check(1'b0, $sformatf("admission of partition %0d with nothing accepted", admit.part));
      end else begin
        entry = expected[admit.part].pop_front();
        check(
            admit.op == entry.admit.op && admit.addr == entry.admit.addr &&
              admit.core == entry.admit.core && admit.target_part == entry.admit.target_part &&
              admit.target_core_valid == entry.admit.target_core_valid &&
              admit.target_core == entry.admit.target_core &&
              admit.txn_id == entry.admit.txn_id,
            $sformatf(
            "partition %0d admitted op %0d addr %h txn %0d, expected op %0d addr %h txn %0d",
            admit.part,
            admit.op,
            admit.addr,
            admit.txn_id,
            entry.admit.op,
            entry.admit.addr,
            entry.admit.txn_id
            ));
        latency_sum[admit.part] += cycle - entry.accepted;
        latency_count[admit.part]++;
        if (cycle - entry.accepted > longint'(latency_worst[admit.part])) begin
          latency_worst[admit.part] = int'(cycle - entry.accepted);
        end
      end
      admitted[admit.part]++;
      if (window_open) begin
        window_admitted[admit.part]++;
      end
      tracker_busy[free_tracker] = 1'b1;
      tracker_part[free_tracker] = admit.part;
      tracker_due[free_tracker]  = cycle + longint'($urandom_range(latency_max, latency_min));
    end

    // Free the retired tracker
    if (retire_choice >= 0) begin
      tracker_busy[retire_choice] = 1'b0;
    end

    // Check occupancy limits
    // The count held here includes the request staged for admission, so each limit has one more.
    total_held = 0;
    for (int part = 0; part < Partitions; part++) begin
      total_held += held(part);
      if (held(part) > peak_held[part]) begin
        peak_held[part] = held(part);
      end
      if (held(part) <= setting[part].max_entries + 1) begin
        cap_limit[part] = setting[part].max_entries;
      end
      check(held(part) <= cap_limit[part] + 1, $sformatf(
            "partition %0d holds %0d requests, limit %0d", part, held(part), cap_limit[part]));
    end
    check(total_held <= Entries + 1, $sformatf(
          "%0d requests held in %0d entries", total_held, Entries));

    // Check that a partition with free reserved entries is never kept waiting
    // An entry given back counts one cycle late, so a guarantee may lag by two cycles.
    for (int part = 0; part < Partitions; part++) begin
      if (guarantee_check && ports_open && !core_req_ready[part] && held(
              part
          ) + 1 <= setting[part].reserved_entries && held(
              part
          ) + 1 <= setting[part].max_entries) begin
        starved[part]++;
        check(starved[part] < GuaranteeCycles, $sformatf(
              "partition %0d with free reserved entries closed for %0d cycles", part, starved[part]
              ));
      end else begin
        starved[part] = 0;
      end
    end
  endtask

  // Run cycles
  task automatic run(int unsigned cycles);
    repeat (cycles) step();
  endtask

  // Stop the traffic and wait until every request is admitted
  task automatic drain();
    int unsigned waited;
    core_flood = '0;
    io_flood = '0;
    force_valid = 1'b0;
    hold_trackers = 1'b0;
    free_block_percent = 0;
    latency_min = 1;
    latency_max = 4;
    for (int part = 0; part < Partitions; part++) begin
      single_pending[part] = 0;
    end
    waited = 0;
    while (waited < 20_000) begin
      int unsigned pending;
      pending = 0;
      for (int part = 0; part < Partitions; part++) begin
        pending += held(part);
      end
      if (pending == 0) begin
        break;
      end
      step();
      waited++;
    end
    for (int part = 0; part < Partitions; part++) begin
      check(held(part) == 0, $sformatf(
            "partition %0d still holds %0d requests after draining", part, held(part)));
    end
    run(4);
    check(!admit_valid, "admission with nothing held");
  endtask

  // Ports stay closed until both enable and init done
  task automatic case_closed_ports();
    begin_case("closed ports");
    reset_dut();
    default_settings();
    core_flood = '1;
    io_flood = '1;
    force_valid = 1'b1;
    run(20);
    init_done = 1'b1;
    run(10);
    enable = 1'b1;
    init_done = 1'b0;
    run(10);
    check(accepted.sum() == 0, "request taken while closed");
    check(core_req_ready == '0, "ready before the ports were opened");
    init_done = 1'b1;
    step();
    check(core_req_ready == '1 && io_req_ready == '1, "ports not open one edge after opening");
    force_valid = 1'b0;
    run(300);
    check(accepted.sum() > 300, "too few requests taken after opening");
    enable = 1'b0;
    step();
    step();
    check(core_req_ready == '0 && io_req_ready == '0, "ports still open after enable fell");
    drain();
    end_case();
  endtask

  // Unknown opcodes are taken, reported and dropped
  task automatic case_bad_opcode();
    begin_case("bad opcode");
    reset_dut();
    default_settings();
    open_ports();
    core_flood = '1;
    io_flood = '1;
    core_percent = 60;
    io_percent = 60;
    bad_percent = 30;
    run(3_000);
    bad_percent = 0;
    drain();
    check(bad_cycles > 100, $sformatf("only %0d cycles with a bad request", bad_cycles));
    check(error_pulses == bad_cycles, $sformatf(
          "%0d error pulses for %0d cycles with bad requests", error_pulses, bad_cycles));
    end_case();
  endtask

  // A nearly full buffer never takes more than it holds
  // One partition is given every entry as its reserve, so the buffer can be filled to any level
  // with the core channel alone. The first request is staged for admission, which never comes.
  task automatic case_full_buffer(bit pair);
    int unsigned count_before;
    int unsigned fill;
    begin_case(pair ? "62 entries, core and I/O pair" : "63 entries, core and I/O offered");
    reset_dut();
    default_settings();
    for (int part = 0; part < Partitions; part++) begin
      setting[part].reserved_entries = (part == 0) ? Entries : 0;
      setting[part].max_entries = (part == 0) ? Entries : 0;
    end
    apply_settings();
    open_ports();
    hold_trackers = 1'b1;
    free_block_percent = 100;

    // Fill with core requests
    fill = pair ? Entries - 2 : Entries - 1;
    core_flood = part_vec_t'(1);
    while (accepted.sum() < fill + 1) begin
      step();
    end
    core_flood = '0;
    run(3);
    check(accepted.sum() == fill + 1, $sformatf(
          "%0d requests taken, expected %0d", accepted.sum(), fill + 1));
    check(pair ? (core_req_ready[0] && io_req_ready[0]) : (core_req_ready[0] != io_req_ready[0]),
          $sformatf(
          "with %0d entries used the ports show core %b and I/O %b",
          fill,
          core_req_ready[0],
          io_req_ready[0]
          ));

    // Offer both channels, first on the open partition and then on every one
    count_before = accepted.sum();
    core_flood = part_vec_t'(1);
    io_flood = part_vec_t'(1);
    force_valid = 1'b1;
    step();
    core_flood = '1;
    io_flood   = '1;
    check(
        accepted.sum() == count_before + (pair ? 2 : 1), $sformatf(
        "%0d requests taken in one cycle with %0d entries used", accepted.sum() - count_before, fill
        ));
    run(50);
    check(accepted.sum() == Entries + 1, $sformatf(
          "%0d requests taken into %0d entries", accepted.sum(), Entries));
    check(core_req_ready == '0 && io_req_ready == '0, "ports open with the buffer full");
    drain();
    end_case();
  endtask

  // Reserves beyond the buffer never overrun it
  // Two partitions each reserve every entry, so only the count of free entries can stop them.
  task automatic case_over_reserved();
    int unsigned count_before;
    begin_case("reserves beyond the buffer");
    reset_dut();
    default_settings();
    for (int part = 0; part < Partitions; part++) begin
      setting[part].reserved_entries = (part < 2) ? Entries : 0;
      setting[part].max_entries = (part < 2) ? Entries : 0;
    end
    apply_settings();
    open_ports();
    guarantee_check = 1'b0;
    hold_trackers = 1'b1;
    free_block_percent = 100;
    core_flood = part_vec_t'(1);
    while (accepted.sum() < Entries) begin
      step();
    end
    core_flood = '0;
    run(3);
    check(accepted.sum() == Entries, $sformatf(
          "%0d requests taken, expected %0d", accepted.sum(), Entries));
    check((io_req_ready & core_req_ready) == '0,
          "both ports of a partition open with one entry left");
    count_before = accepted.sum();
    core_flood = part_vec_t'(3);
    io_flood = part_vec_t'(3);
    force_valid = 1'b1;
    run(50);
    check(accepted.sum() == count_before + 1, $sformatf(
          "%0d requests taken into the last entry", accepted.sum() - count_before));
    drain();
    end_case();
  endtask

  // A flooding partition never keeps an idle one waiting
  task automatic case_flood_beside_idle();
    int unsigned shared;
    int unsigned lone_limit;
    begin_case("flood beside idle");
    reset_dut();
    default_settings();
    setting[1].reserved_entries = 4;
    apply_settings();
    open_ports();
    core_flood = part_vec_t'(1);
    io_flood = part_vec_t'(1);
    latency_min = 300;
    latency_max = 500;
    for (int request = 0; request < 40; request++) begin
      run($urandom_range(800, 520));
      single_pending[1] = 1;
    end
    run(100);
    // Alone, a partition may hold its reserve and half of the shared entries
    // The count held here includes the staged request, and a core and an I/O arrival in one
    // cycle can take the partition one past the threshold.
    shared = Entries;
    for (int part = 0; part < Partitions; part++) begin
      shared -= setting[part].reserved_entries;
    end
    lone_limit = setting[0].reserved_entries + (shared + 1) / 2;
    check(peak_held[0] >= lone_limit && peak_held[0] <= lone_limit + 2, $sformatf(
          "flooding partition held up to %0d requests, expected %0d to %0d",
          peak_held[0],
          lone_limit,
          lone_limit + 2
          ));
    check(latency_count[1] >= 40, $sformatf(
          "idle partition had only %0d admissions", latency_count[1]));
    check(latency_worst[1] <= IdleGrantLimit, $sformatf(
          "idle partition waited %0d cycles for a grant", latency_worst[1]));
    $display(
        "tb_ingress: flood beside idle: flooding partition peak %0d held, idle partition %0d admissions, worst %0d cycles, mean %0.2f",
        peak_held[0], latency_count[1], latency_worst[1],
        real'(latency_sum[1]) / real'(latency_count[1]));
    drain();
    end_case();
  endtask

  // Reserved and maximum tracker credits
  task automatic case_tracker_credits();
    int unsigned shared;
    int unsigned count_before;
    begin_case("tracker credits");
    reset_dut();
    default_settings();
    setting[1].reserved_trackers = 4;
    apply_settings();
    open_ports();
    hold_trackers = 1'b1;
    shared = RequestTrackers;
    for (int part = 0; part < Partitions; part++) begin
      shared -= setting[part].reserved_trackers;
    end

    // One partition takes its reserve and the whole shared rest
    core_flood = part_vec_t'(1);
    run(300);
    check(admitted[0] == 2 + shared, $sformatf(
          "flooding partition admitted %0d, expected %0d", admitted[0], 2 + shared));

    // Others still get their reserves and no more
    single_pending[1] = 6;
    single_pending[2] = 3;
    run(100);
    check(admitted[1] == 4 && admitted[2] == 2, $sformatf(
          "reserves gave %0d and %0d admissions, expected 4 and 2", admitted[1], admitted[2]));
    check(admitted[0] == 2 + shared, "flooding partition admitted past the shared rest");

    // A reserved tracker comes back to its own partition
    manual_retire[1] = 1;
    run(50);
    check(admitted[1] == 5 && admitted[0] == 2 + shared && admitted[2] == 2,
          "returned reserved tracker not given to its partition");

    // A shared tracker goes to exactly one waiting partition
    count_before = admitted.sum();
    manual_retire[0] = 1;
    run(50);
    check(admitted.sum() == count_before + 1, $sformatf(
          "one shared tracker gave %0d admissions", admitted.sum() - count_before));
    drain();

    // The maximum caps a partition below its share
    reset_dut();
    default_settings();
    setting[3].reserved_trackers = 1;
    setting[3].max_trackers = 3;
    apply_settings();
    open_ports();
    hold_trackers = 1'b1;
    core_flood = part_vec_t'(8);
    run(200);
    check(admitted[3] == 3, $sformatf("capped partition admitted %0d, expected 3", admitted[3]));

    // A raised maximum takes effect under traffic
    setting[3].max_trackers = 5;
    apply_settings();
    run(100);
    check(admitted[3] == 5, $sformatf("raised cap admitted %0d, expected 5", admitted[3]));
    drain();
    end_case();
  endtask

  // Backlogged partitions share admissions by weight
  task automatic case_fairness(int unsigned low, int unsigned high);
    int unsigned weight_sum;
    int unsigned total;
    real         share;
    real         target;
    begin_case($sformatf("fairness, tracker latency %0d to %0d", low, high));
    reset_dut();
    default_settings();
    setting[0].weight = 4;
    setting[1].weight = 2;
    setting[2].weight = 1;
    setting[3].weight = 1;
    apply_settings();
    open_ports();
    core_flood = part_vec_t'(15);
    io_flood = part_vec_t'(15);
    latency_min = low;
    latency_max = high;
    run(FairnessWarmup);
    window_open = 1'b1;
    run(FairnessWindow);
    window_open = 1'b0;
    weight_sum = 0;
    total = 0;
    for (int part = 0; part < SaturatingParts; part++) begin
      weight_sum += setting[part].weight;
      total += window_admitted[part];
    end
    check(window_admitted.sum() == total, "admission of a partition that sent nothing");
    for (int part = 0; part < SaturatingParts; part++) begin
      share  = real'(window_admitted[part]) / real'(total);
      target = real'(setting[part].weight) / real'(weight_sum);
      $display(
          "tb_ingress: fairness: partition %0d weight %0d: %0d of %0d admissions, share %0.4f, target %0.4f, deviation %0.2f%%",
          part, setting[part].weight, window_admitted[part], total, share, target,
          100.0 * (share - target) / target);
      check(
          share >= target * (1.0 - FairnessTolerance) &&
            share <= target * (1.0 + FairnessTolerance),
          $sformatf("partition %0d share %0.4f outside %0.4f +/- 3%%", part, share, target));
    end
    $display("tb_ingress: fairness: %0d admissions in %0d cycles", total, FairnessWindow);
    check(total > FairnessWindow / 4, "too few admissions for a saturated slice");
    drain();
    end_case();
  endtask

  // An idle partition's first request is granted quickly
  // Normal traffic has four partitions saturating at weights 4:2:1:1 beside the idle one (three
  // in the small build, whose fourth partition is the idle one). Heavy traffic has every other
  // partition saturating at weight 15, and the idle partition then sends less often than once
  // per round, which is its share at weight 1.
  task automatic case_idle_first_grant(int unsigned low, int unsigned high, bit heavy);
    int          idle;
    int unsigned round;
    part_vec_t   flooding;
    idle = Partitions - 1;
    begin_case($sformatf(
               "idle first grant, tracker latency %0d to %0d%s",
               low,
               high,
               heavy ? ", others at weight 15" : ""
               ));
    reset_dut();
    default_settings();
    flooding = '0;
    round = 0;
    for (int part = 0; part < idle; part++) begin
      if (heavy || part < SaturatingParts) begin
        flooding[part] = 1'b1;
        setting[part].weight = heavy ? 15 : ((part == 0) ? 4 : (part == 1) ? 2 : 1);
        round += setting[part].weight;
      end
    end
    apply_settings();
    open_ports();
    core_flood = flooding;
    io_flood = flooding;
    latency_min = low;
    latency_max = high;
    run(FairnessWarmup);
    while (latency_count[idle] < 100) begin
      single_pending[idle] = 1;
      run(1);
      while (held(
          idle
      ) != 0) begin
        step();
      end
      run($urandom_range(round + 200, round + 40));
    end
    $display("tb_ingress: idle first grant: %0d requests, worst %0d cycles, mean %0.2f cycles",
             latency_count[idle], latency_worst[idle],
             real'(latency_sum[idle]) / real'(latency_count[idle]));
    check(latency_worst[idle] <= IdleGrantLimit, $sformatf(
          "idle partition waited %0d cycles, limit %0d", latency_worst[idle], IdleGrantLimit));

    // A partition that sends at most once per round is admitted ahead of the round
    check(latency_worst[idle] <= BoostGrantLimit, $sformatf(
          "idle partition waited %0d cycles, so it was not served ahead of the round",
          latency_worst[idle]
          ));
    drain();
    end_case();
  endtask

  // Random settings and traffic, with a reset under traffic
  task automatic case_random();
    int unsigned total_admitted;
    int unsigned tracker_budget;
    begin_case("random traffic");
    pair_cycles = 0;
    same_part_pairs = 0;
    resets_under_traffic = 0;
    total_admitted = 0;
    for (int epoch = 0; epoch < 5; epoch++) begin
      if (epoch != 0) begin
        total_admitted += admitted.sum();
        resets_under_traffic += int'(accepted.sum() != admitted.sum());
      end
      reset_dut();
      default_settings();

      // Draw entry settings, whose reserves fit the buffer
      for (int part = 0; part < Partitions; part++) begin
        setting[part].reserved_entries = $urandom_range(6, 0);
        setting[part].max_entries = $urandom_range(40, 1);
        cap_limit[part] = setting[part].max_entries;
      end
      apply_settings();

      // Check that the first cycle after reset takes nothing
      step();
      check(core_req_ready == '0 && !admit_valid, "activity in the first cycle after reset");
      open_ports();
      for (int segment = 0; segment < 5; segment++) begin
        // Leave at least one shared tracker, which partitions without a reserve need
        tracker_budget = RequestTrackers - 1;
        for (int part = 0; part < Partitions; part++) begin
          setting[part].weight = $urandom_range(15, 0);
          setting[part].reserved_trackers =
              $urandom_range((tracker_budget < 6) ? tracker_budget : 6, 0);
          tracker_budget -= setting[part].reserved_trackers;
          setting[part].max_trackers = $urandom_range(40, 1);
        end
        apply_settings();
        core_flood = part_vec_t'($urandom);
        io_flood = part_vec_t'($urandom);
        core_percent = $urandom_range(100, 10);
        io_percent = $urandom_range(100, 0);
        bad_percent = $urandom_range(5, 0);
        latency_min = $urandom_range(30, 1);
        latency_max = latency_min + $urandom_range(200, 0);
        free_block_percent = $urandom_range(30, 0);
        for (int part = 0; part < Partitions; part++) begin
          single_pending[part] = $urandom_range(3, 0);
        end
        run(1_500);
      end

      // Shrink an entry cap under traffic
      guarantee_check = 1'b0;
      setting[0].max_entries = 2;
      apply_settings();
      run(1_000);

      // End with a drain, or with a reset under traffic
      if (epoch % 2 == 0) begin
        bad_percent = 0;
        drain();
      end
    end
    total_admitted += admitted.sum();
    $display(
        "tb_ingress: random traffic: %0d admissions, %0d cycles with both channels, %0d of them into one partition, %0d resets under traffic",
        total_admitted, pair_cycles, same_part_pairs, resets_under_traffic);
    check(same_part_pairs > 0 && resets_under_traffic > 0, "random traffic missed a case");
    end_case();
  endtask

  // Run every case
  initial begin
    enable = 1'b0;
    init_done = 1'b0;
    core_req_valid = 1'b0;
    io_req_valid = 1'b0;
    core_req = '0;
    io_req = '0;
    free_valid = 1'b0;
    free_tracker = '0;
    retire_valid = 1'b0;
    retire_part = '0;
    txn_counter = 0;
    clear_traffic();
    default_settings();
    case_closed_ports();
    case_bad_opcode();
    case_full_buffer(1'b0);
    case_full_buffer(1'b1);
    case_over_reserved();
    case_flood_beside_idle();
    case_tracker_credits();
    case_fairness(20, 120);
    case_fairness(1, 8);
    case_idle_first_grant(20, 120, 1'b0);
    case_idle_first_grant(1, 8, 1'b0);
    case_idle_first_grant(1, 8, 1'b1);
    case_random();
    `KLS_UNIT_VERDICT("tb_ingress")
  end

endmodule
