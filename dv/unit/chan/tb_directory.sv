// Snoop and ack unit testbench
`include "kls_types.svh"

module tb_directory;

`ifdef TB_FULL_BUILD
  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgFull;
`else
  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall;
`endif

  `KLS_CHANNEL_TYPES(Cfg)
  `KLS_SLICE_TYPES(Cfg)

  // Snoop queue depth of the unit
  localparam int unsigned SnoopSlots = 4;

  localparam int unsigned Trackers = Cfg.trackers;
  localparam int unsigned Cores = Cfg.cores;
  localparam int unsigned WbEntries = Cfg.wb_entries;
  localparam int unsigned TrackerIds = 1 << kls_pkg::tracker_width(Cfg);
  localparam int unsigned Cycles = 24_000;
  localparam int unsigned ResetCycle = 12_000;
  localparam int unsigned ResetLength = 3;
  localparam int unsigned DrainCycles = 2_000;
  localparam int unsigned MaxSnoopAge = 1_500;

  // Traffic phases
  typedef enum int unsigned {
    PhaseMixed,
    PhaseFullQueue,
    PhaseOpenChannel
  } phase_e;

  typedef enum int unsigned {
    BadNoSnoop,
    BadNotTargeted,
    BadDuplicate,
    BadUnknownId,
    BadCompAckUnexpected,
    BadCompAckDuplicate,
    BadKinds
  } bad_e;

  typedef struct {
    longint unsigned due;
    trk_t            tracker;
    core_t           core;
    kls_pkg::ack_e   ack;
  } ack_plan_t;

  typedef struct {
    bit    lb_write;
    bit    wb_write;
    trk_t  write_tracker;
    trk_t  tracker;
    wb_idx_t wb_index;
    line_t data;
    poison_t poison;
    bit    done;
    bit    compack;
    bit    done_data;
    bit    error;
  } expect_t;

  typedef struct {
    longint unsigned visible;
    trk_t            tracker;
    line_t           data;
    poison_t         poison;
  } lb_write_t;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;

  // Unit ports
  logic             snp_avail;
  logic             snp_send_valid;
  kls_pkg::snp_op_e snp_send_op;
  line_addr_t       snp_send_addr;
  core_vec_t        snp_send_targets;
  logic             snp_send_owner;
  trk_t             snp_send_trk;
  logic             snp_send_to_wb;
  wb_idx_t          snp_send_wb_idx;
  logic             acks_done_valid;
  trk_t             acks_done_trk;
  logic             acks_done_data;
  logic             compack_valid;
  trk_t             compack_trk;
  logic             compack_data;
  trk_vec_t         compack_expected;
  logic             snp_valid;
  snp_req_t         snp;
  logic             snp_ready;
  logic             snp_ack_valid;
  snp_ack_t         snp_ack;
  logic             lb_ack_valid;
  trk_t             lb_ack_trk;
  line_t            lb_ack_data;
  poison_t          lb_ack_poison;
  logic             wb_ack_valid;
  wb_idx_t          wb_ack_idx;
  line_t            wb_ack_data;
  poison_t          wb_ack_poison;
  logic             error_valid;
  kls_pkg::err_e    error;

  kls_directory #(
      .Cfg      (Cfg),
      .snp_req_t(snp_req_t),
      .snp_ack_t(snp_ack_t)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .snp_avail_o       (snp_avail),
      .snp_held_i        (2'b00),
      .snp_send_valid_i  (snp_send_valid),
      .snp_send_op_i     (snp_send_op),
      .snp_send_addr_i   (snp_send_addr),
      .snp_send_targets_i(snp_send_targets),
      .snp_send_owner_i  (snp_send_owner),
      .snp_send_trk_i    (snp_send_trk),
      .snp_send_to_wb_i  (snp_send_to_wb),
      .snp_send_wb_idx_i (snp_send_wb_idx),
      .acks_done_valid_o (acks_done_valid),
      .acks_done_trk_o   (acks_done_trk),
      .acks_done_data_o  (acks_done_data),
      .compack_valid_o   (compack_valid),
      .compack_trk_o     (compack_trk),
      .compack_data_o    (compack_data),
      .compack_expected_i(compack_expected),
      .snp_valid_o       (snp_valid),
      .snp_o             (snp),
      .snp_ready_i       (snp_ready),
      .snp_ack_valid_i   (snp_ack_valid),
      .snp_ack_i         (snp_ack),
      .lb_ack_valid_o    (lb_ack_valid),
      .lb_ack_trk_o      (lb_ack_trk),
      .lb_ack_data_o     (lb_ack_data),
      .lb_ack_poison_o   (lb_ack_poison),
      .wb_ack_valid_o    (wb_ack_valid),
      .wb_ack_idx_o      (wb_ack_idx),
      .wb_ack_data_o     (wb_ack_data),
      .wb_ack_poison_o   (wb_ack_poison),
      .error_valid_o     (error_valid),
      .error_o           (error)
  );

  always #5 clk = ~clk;

  // Checks and random numbers
  int unsigned errors = 0;
  int unsigned rng_state;
  longint unsigned cycle = 0;

  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors <= 20) begin
        $error("tb_directory: cycle %0d: %s", cycle, message);
      end
    end
  endfunction

  function automatic int unsigned random32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return random32() % limit;
  endfunction

  function automatic bit chance(int unsigned percent);
    return random_below(100) < percent;
  endfunction

  function automatic line_t random_line();
    line_t value;
    for (int unsigned word = 0; word < kls_pkg::LineWidth / 32; word++) begin
      value[word*32+:32] = random32();
    end
    return value;
  endfunction

  // Reference state of the core side and the cores
  bit              busy              [ Trackers];
  core_vec_t       targets           [ Trackers];
  core_vec_t       owed              [ Trackers];
  bit              to_wb             [ Trackers];
  bit              owner             [ Trackers];
  wb_idx_t         wb_index          [ Trackers];
  bit              data_seen         [ Trackers];
  line_t           last_data         [ Trackers];
  poison_t         last_poison       [ Trackers];
  longint unsigned push_cycle        [ Trackers];
  bit              wb_in_use         [WbEntries];
  bit              expecting         [ Trackers];
  bit              compack_sent      [ Trackers];
  line_t           compack_line      [ Trackers];
  poison_t         compack_poison    [ Trackers];
  longint unsigned quiet_until       [ Trackers];
  ack_plan_t       plans             [        $];
  snp_req_t        queued            [        $];
  expect_t         expected          [longint unsigned];
  lb_write_t       lb_writes         [        $];
  line_t           lb_model          [ Trackers];
  poison_t         lb_poison_model   [ Trackers];
  line_t           wb_model          [WbEntries];
  poison_t         wb_poison_model   [WbEntries];
  int unsigned     queue_count;

  // Pending S4 push
  bit              s4_valid;
  trk_t            s4_trk;
  snp_req_t        s4_req;
  bit              s4_to_wb;
  bit              s4_owner;
  wb_idx_t         s4_wb_index;

  // Coverage of the run
  int unsigned     snoops_sent;
  int unsigned     snoops_done;
  int unsigned     data_to_lb;
  int unsigned     data_to_wb;
  int unsigned     data_dropped;
  int unsigned     compacks_done;
  int unsigned     compack_with_data;
  int unsigned     bad_sent          [ BadKinds];
  int unsigned     full_cycles;
  int unsigned     avail_low_open;
  int unsigned     reorder_count;
  phase_e          phase;
  bit              repeat_compack;
  trk_t            repeat_tracker;
  bit              draining;

  function automatic void clear_model();
    for (int unsigned index = 0; index < Trackers; index++) begin
      busy[index] = 1'b0;
      owed[index] = '0;
      targets[index] = '0;
      data_seen[index] = 1'b0;
      expecting[index] = 1'b0;
      compack_sent[index] = 1'b0;
      quiet_until[index] = 0;
    end
    for (int unsigned index = 0; index < WbEntries; index++) begin
      wb_in_use[index] = 1'b0;
    end
    plans.delete();
    queued.delete();
    expected.delete();
    lb_writes.delete();
    queue_count = 0;
    s4_valid = 1'b0;
    repeat_compack = 1'b0;
  endfunction

  function automatic void expect_at(longint unsigned at, expect_t item);
    expect_t merged;
    if (expected.exists(at)) begin
      merged = expected[at];
    end else begin
      merged = '{default: '0};
    end
    if (item.lb_write || item.wb_write) begin
      check(!merged.lb_write && !merged.wb_write, "testbench planned two data writes in one cycle");
      merged.lb_write = item.lb_write;
      merged.wb_write = item.wb_write;
      merged.write_tracker = item.write_tracker;
      merged.wb_index = item.wb_index;
      merged.data = item.data;
      merged.poison = item.poison;
    end
    if (item.done || item.compack) begin
      check(!merged.done && !merged.compack, "testbench planned two completions in one cycle");
      merged.done = item.done;
      merged.compack = item.compack;
      merged.done_data = item.done_data;
      merged.tracker = item.tracker;
    end
    merged.error |= item.error;
    expected[at] = merged;
  endfunction

  // Pick a free tracker and wb entry for the next snoop
  function automatic bit plan_snoop();
    int unsigned start;
    int unsigned tracker;
    bit found;
    core_vec_t vector;
    found = 1'b0;
    start = random_below(Trackers);
    for (int unsigned step = 0; step < Trackers && !found; step++) begin
      tracker = (start + step) % Trackers;
      if (!busy[tracker] && !expecting[tracker] && !(s4_valid && s4_trk == trk_t'(tracker))) begin
        found = 1'b1;
      end
    end
    if (!found) begin
      return 1'b0;
    end

    // Mostly one or two targets, sometimes many
    vector = '0;
    if (chance(20)) begin
      while (vector == '0) begin
        vector = core_vec_t'(random32());
      end
    end else begin
      vector[random_below(Cores)] = 1'b1;
      if (chance(40)) begin
        vector[random_below(Cores)] = 1'b1;
      end
    end

    s4_trk = trk_t'(tracker);
    s4_req = '0;
    s4_req.snoop_id = trk_t'(tracker);
    s4_req.targets = vector;
    s4_req.addr = {line_addr_t'({random32(), random32()}), 7'd0};
    s4_req.opcode = chance(50) ? kls_pkg::SnpInvalidate : kls_pkg::SnpShared;
    s4_to_wb = 1'b0;
    s4_wb_index = '0;

    // Mark most single-target snoops as sent to an owner pointer
    s4_owner = $onehot(vector) && chance(90);
    if (chance(35)) begin
      start = random_below(WbEntries);
      for (int unsigned step = 0; step < WbEntries; step++) begin
        if (!s4_to_wb && !wb_in_use[(start+step)%WbEntries]) begin
          s4_to_wb = 1'b1;
          s4_wb_index = wb_idx_t'((start + step) % WbEntries);
        end
      end
    end
    if (s4_to_wb) begin
      wb_in_use[s4_wb_index] = 1'b1;
    end
    busy[tracker] = 1'b1;
    return 1'b1;
  endfunction

  // Drive the snoop that S3 reserved in the previous cycle
  function automatic void drive_push();
    snp_send_valid = s4_valid;
    snp_send_trk = s4_trk;
    snp_send_op = s4_req.opcode;
    snp_send_addr = s4_req.addr[Cfg.addr_width-1:kls_pkg::LineOffsetWidth];
    snp_send_targets = s4_req.targets;
    snp_send_to_wb = s4_to_wb;
    snp_send_owner = s4_owner;
    snp_send_wb_idx = s4_wb_index;
    if (s4_valid) begin
      targets[s4_trk] = s4_req.targets;
      owed[s4_trk] = s4_req.targets;
      to_wb[s4_trk] = s4_to_wb;
      owner[s4_trk] = s4_owner;
      wb_index[s4_trk] = s4_wb_index;
      data_seen[s4_trk] = 1'b0;
      push_cycle[s4_trk] = cycle;
      queued.push_back(s4_req);
      snoops_sent++;
    end
  endfunction

  // Build a snoop ack or CompAck
  function automatic snp_ack_t make_ack(trk_t tracker, core_t core, kls_pkg::ack_e kind);
    snp_ack_t ack;
    ack = '0;
    ack.id = tracker;
    ack.core = core;
    ack.ack = kind;
    if (kind == kls_pkg::AckData || kind == kls_pkg::CompAckData) begin
      ack.data   = random_line();
      ack.poison = poison_t'(random32());
    end
    return ack;
  endfunction

  // Choose a bad ack that the unit must reject at its check one cycle later
  function automatic bit make_bad_ack(output snp_ack_t ack, output bad_e kind);
    int unsigned tracker;
    int unsigned core;
    kind = bad_e'(random_below(BadKinds));
    tracker = random_below(Trackers);
    core = random_below(Cores);

    // Look for a tracker in the state that this kind needs
    for (int unsigned step = 0; step < Trackers; step++) begin
      int unsigned candidate;
      bit fits;
      candidate = (tracker + step) % Trackers;
      case (kind)
        BadNotTargeted: fits = owed[candidate] != '0 && targets[candidate] != '1;
        BadDuplicate: fits = owed[candidate] != '0 && (targets[candidate] & ~owed[candidate]) != '0;
        BadCompAckDuplicate: fits = expecting[candidate] && compack_sent[candidate];
        default: fits = 1'b1;
      endcase
      if (fits) begin
        tracker = candidate;
        break;
      end
    end
    for (int unsigned step = 0; step < Cores; step++) begin
      int unsigned candidate;
      bit fits;
      candidate = (core + step) % Cores;
      case (kind)
        BadNotTargeted: fits = !targets[tracker][candidate];
        BadDuplicate: fits = targets[tracker][candidate] && !owed[tracker][candidate];
        default: fits = 1'b1;
      endcase
      if (fits) begin
        core = candidate;
        break;
      end
    end
    case (kind)
      BadNoSnoop: begin
        if (owed[tracker] != '0 || (s4_valid && s4_trk == trk_t'(tracker))) begin
          return 1'b0;
        end
        ack = make_ack(trk_t'(tracker), core_t'(core),
                       chance(50) ? kls_pkg::AckData : kls_pkg::AckNoData);
      end
      BadNotTargeted: begin
        if (owed[tracker] == '0 || targets[tracker][core]) begin
          return 1'b0;
        end
        ack = make_ack(trk_t'(tracker), core_t'(core),
                       chance(50) ? kls_pkg::AckData : kls_pkg::AckNoData);
      end
      BadDuplicate: begin
        if (owed[tracker] == '0 || !targets[tracker][core] || owed[tracker][core]) begin
          return 1'b0;
        end
        ack = make_ack(trk_t'(tracker), core_t'(core),
                       chance(50) ? kls_pkg::AckData : kls_pkg::AckNoData);
      end
      BadUnknownId: begin
        if (TrackerIds == Trackers) begin
          return 1'b0;
        end
        ack = make_ack(
            trk_t'(Trackers + random_below(
                TrackerIds - Trackers
            )),
            core_t'(core),
            chance(
                50) ? kls_pkg::AckData : kls_pkg::CompAck
        );
      end
      BadCompAckUnexpected: begin
        if (expecting[tracker]) begin
          return 1'b0;
        end
        ack = make_ack(trk_t'(tracker), core_t'(core),
                       chance(50) ? kls_pkg::CompAckData : kls_pkg::CompAck);
        quiet_until[tracker] = cycle + 3;
      end
      default: begin
        if (!expecting[tracker] || !compack_sent[tracker]) begin
          return 1'b0;
        end
        ack = make_ack(trk_t'(tracker), core_t'(core),
                       chance(50) ? kls_pkg::CompAckData : kls_pkg::CompAck);
      end
    endcase
    return 1'b1;
  endfunction

  // Send at most one ack this cycle
  function automatic void drive_ack();
    snp_ack_t ack;
    bad_e kind;
    int unsigned pick;
    expect_t item;
    bit sent;
    snp_ack_valid = 1'b0;
    snp_ack = '0;
    sent = 1'b0;

    // Repeat the last CompAck now and then
    if (!draining && repeat_compack && chance(
            40
        ) && expecting[repeat_tracker] && compack_sent[repeat_tracker]) begin
      snp_ack_valid = 1'b1;
      snp_ack = make_ack(repeat_tracker, core_t'(random_below(Cores)), kls_pkg::CompAck);
      bad_sent[BadCompAckDuplicate]++;
      item = '{default: '0};
      item.error = 1'b1;
      expect_at(cycle + 2, item);
      repeat_compack = 1'b0;
      return;
    end
    repeat_compack = 1'b0;

    // A bad ack now and then, in place of a good one
    if (!draining && chance(6)) begin
      if (make_bad_ack(ack, kind)) begin
        snp_ack_valid = 1'b1;
        snp_ack = ack;
        bad_sent[kind]++;
        item = '{default: '0};
        item.error = 1'b1;
        expect_at(cycle + 2, item);
        sent = 1'b1;
      end
    end
    if (sent || chance(10)) begin
      return;
    end

    // Take the ack that is due soonest
    pick = plans.size();
    for (int unsigned index = 0; index < plans.size(); index++) begin
      if (plans[index].due <= cycle && (pick == plans.size() || plans[index].due < plans[pick].due))
      begin
        pick = index;
      end
    end
    if (pick == plans.size()) begin
      return;
    end
    if (pick != 0) begin
      reorder_count++;
    end
    ack = make_ack(plans[pick].tracker, plans[pick].core, plans[pick].ack);
    plans.delete(pick);
    snp_ack_valid = 1'b1;
    snp_ack = ack;

    item = '{default: '0};
    if (ack.ack == kls_pkg::CompAck || ack.ack == kls_pkg::CompAckData) begin
      compack_sent[ack.id] = 1'b1;
      repeat_compack = 1'b1;
      repeat_tracker = ack.id;
      if (ack.ack == kls_pkg::CompAckData) begin
        compack_line[ack.id] = ack.data;
        compack_poison[ack.id] = ack.poison;
        item.lb_write = 1'b1;
        item.write_tracker = ack.id;
        item.data = ack.data;
        item.poison = ack.poison;
        expect_at(cycle + 1, item);
        item = '{default: '0};
      end
      item.compack   = 1'b1;
      item.tracker   = ack.id;
      item.done_data = (ack.ack == kls_pkg::CompAckData);
      expect_at(cycle + 3, item);
      return;
    end

    check(owed[ack.id][ack.core], "testbench sent an ack that is not owed");
    owed[ack.id][ack.core] = 1'b0;
    // Expect data only from an owner pointer's core
    if (ack.ack == kls_pkg::AckData && !owner[ack.id]) begin
      data_dropped++;
    end
    if (ack.ack == kls_pkg::AckData && owner[ack.id]) begin
      data_seen[ack.id] = 1'b1;
      last_data[ack.id] = ack.data;
      last_poison[ack.id] = ack.poison;
      item.lb_write = !to_wb[ack.id];
      item.wb_write = to_wb[ack.id];
      item.write_tracker = ack.id;
      item.wb_index = wb_index[ack.id];
      item.data = ack.data;
      item.poison = ack.poison;
      expect_at(cycle + 1, item);
      item = '{default: '0};
    end
    if (owed[ack.id] == '0) begin
      item.done = 1'b1;
      item.tracker = ack.id;
      item.done_data = data_seen[ack.id];
      expect_at(cycle + 3, item);
    end
  endfunction

  // Raise CompAck expectations now and then
  function automatic void drive_expectations();
    int unsigned tracker;
    if (!draining && chance(5)) begin
      tracker = random_below(Trackers);
      if (!busy[tracker] && !expecting[tracker] && cycle > quiet_until[tracker] &&
          !(s4_valid && s4_trk == trk_t'(tracker))) begin
        expecting[tracker] = 1'b1;
        compack_sent[tracker] = 1'b0;
        plans.push_back('{due: cycle + 2 + random_below(30), tracker: trk_t'(tracker),
                        core: core_t'(random_below(Cores)),
                        ack: chance(50) ? kls_pkg::CompAckData : kls_pkg::CompAck});
      end
    end
    for (int unsigned index = 0; index < Trackers; index++) begin
      compack_expected[index] = expecting[index];
    end
  endfunction

  // Apply line-buffer writes that are readable in this cycle
  function automatic void apply_lb_writes();
    while (lb_writes.size() != 0 && lb_writes[0].visible <= cycle) begin
      lb_model[lb_writes[0].tracker] = lb_writes[0].data;
      lb_poison_model[lb_writes[0].tracker] = lb_writes[0].poison;
      void'(lb_writes.pop_front());
    end
  endfunction

  // Compare the outputs of this cycle with the plan
  function automatic void check_outputs();
    expect_t item;
    if (expected.exists(cycle)) begin
      item = expected[cycle];
      expected.delete(cycle);
    end else begin
      item = '{default: '0};
    end

    // Ack data writes
    check(lb_ack_valid == item.lb_write, $sformatf(
          "line-buffer write %b, expected %b", lb_ack_valid, item.lb_write));
    check(wb_ack_valid == item.wb_write, $sformatf(
          "writeback write %b, expected %b", wb_ack_valid, item.wb_write));
    if (lb_ack_valid && item.lb_write) begin
      check(
          lb_ack_trk == item.write_tracker && lb_ack_data == item.data &&
            lb_ack_poison == item.poison,
          $sformatf(
          "line-buffer write to tracker %0d, expected %0d, or wrong data",
          lb_ack_trk,
          item.write_tracker
          ));
      lb_writes.push_back('{visible: cycle + 2, tracker: lb_ack_trk, data: lb_ack_data,
                          poison: lb_ack_poison});
      data_to_lb++;
    end
    if (wb_ack_valid && item.wb_write) begin
      check(wb_ack_idx == item.wb_index && wb_ack_data == item.data && wb_ack_poison == item.poison,
            $sformatf(
            "writeback write to entry %0d, expected %0d, or wrong data", wb_ack_idx, item.wb_index
            ));
      wb_model[wb_ack_idx] = wb_ack_data;
      wb_poison_model[wb_ack_idx] = wb_ack_poison;
      data_to_wb++;
    end

    // Errors
    check(error_valid == item.error, $sformatf("error %b, expected %b", error_valid, item.error));
    if (error_valid) begin
      check(error == kls_pkg::ErrBadAck, $sformatf("error code %s", error.name()));
    end

    // Completion of a snoop
    check(acks_done_valid == item.done, $sformatf(
          "acks_done %b, expected %b", acks_done_valid, item.done));
    if (acks_done_valid && item.done) begin
      check(acks_done_trk == item.tracker && acks_done_data == item.done_data, $sformatf(
            "acks_done for tracker %0d data %b, expected %0d data %b",
            acks_done_trk,
            acks_done_data,
            item.tracker,
            item.done_data
            ));
      if (item.done_data && to_wb[item.tracker]) begin
        check(
            wb_model[wb_index[item.tracker]] == last_data[item.tracker] &&
              wb_poison_model[wb_index[item.tracker]] == last_poison[item.tracker],
            "writeback entry lacks the ack data at acks_done");
      end else if (item.done_data) begin
        check(
            lb_model[item.tracker] == last_data[item.tracker] &&
              lb_poison_model[item.tracker] == last_poison[item.tracker],
            "line buffer lacks the ack data at acks_done");
      end
      busy[item.tracker] = 1'b0;
      if (to_wb[item.tracker]) begin
        wb_in_use[wb_index[item.tracker]] = 1'b0;
      end
      snoops_done++;
    end

    // CompAck
    check(compack_valid == item.compack, $sformatf(
          "compack %b, expected %b", compack_valid, item.compack));
    if (compack_valid && item.compack) begin
      check(compack_trk == item.tracker && compack_data == item.done_data, $sformatf(
            "compack for tracker %0d data %b, expected %0d data %b",
            compack_trk,
            compack_data,
            item.tracker,
            item.done_data
            ));
      if (item.done_data) begin
        check(
            lb_model[item.tracker] == compack_line[item.tracker] &&
              lb_poison_model[item.tracker] == compack_poison[item.tracker],
            "line buffer lacks the CompAckData line at compack");
        compack_with_data++;
      end
      expecting[item.tracker]   = 1'b0;
      quiet_until[item.tracker] = cycle + 2;
      compacks_done++;
    end
  endfunction

  // Check the slot offer against the queue after this cycle's push
  function automatic void check_avail();
    bit expected_avail;
    expected_avail = (queue_count + int'(snp_send_valid)) < SnoopSlots;
    check(snp_avail == expected_avail, $sformatf(
          "snp_avail %b with %0d queued and push %b", snp_avail, queue_count, snp_send_valid));
    full_cycles += int'(!snp_avail);
    if (phase == PhaseOpenChannel) begin
      avail_low_open += int'(!snp_avail);
    end
  endfunction

  // Take a snoop off the channel and plan its acks
  function automatic void take_snoop();
    snp_req_t head;
    int unsigned delay;
    if (!(snp_valid && snp_ready)) begin
      return;
    end
    check(queued.size() != 0, "snoop on the channel that was never sent");
    if (queued.size() == 0) begin
      return;
    end
    head = queued.pop_front();
    check(snp == head, $sformatf("snoop %h, expected %h", snp, head));
    for (int unsigned core = 0; core < Cores; core++) begin
      if (head.targets[core]) begin
        delay = chance(5) ? 60 + random_below(120) : 1 + random_below(25);
        plans.push_back('{due: cycle + delay, tracker: head.snoop_id, core: core_t'(core),
                        ack: chance(30) ? kls_pkg::AckData : kls_pkg::AckNoData});
      end
    end
  endfunction

  // Flag snoops that never complete
  function automatic void check_ages();
    for (int unsigned index = 0; index < Trackers; index++) begin
      if (busy[index] && owed[index] != '0 && cycle - push_cycle[index] > MaxSnoopAge) begin
        check(1'b0, $sformatf(
              "snoop of tracker %0d outstanding for %0d cycles", index, cycle - push_cycle[index]));
        busy[index] = 1'b0;
      end
    end
  endfunction

  // Check idle outputs during reset
  function automatic void check_reset_outputs();
    check(
        !snp_valid && !acks_done_valid && !compack_valid && !lb_ack_valid && !wb_ack_valid &&
          !error_valid && snp_avail,
        "outputs not idle in reset");
  endfunction

  // Run the phases
  initial begin
    bit want;
    int unsigned seed;
    int unsigned last_report;
    // Seed from the simulator, or from +seed=N to get the same stimulus on every simulator
    rng_state = $urandom();
    if ($value$plusargs("seed=%d", seed)) begin
      rng_state = seed;
    end
    if (rng_state == 0) begin
      rng_state = 32'h1f2e_3d4c;
    end
    for (int unsigned kind = 0; kind < BadKinds; kind++) begin
      bad_sent[kind] = 0;
    end
    snoops_sent = 0;
    snoops_done = 0;
    data_to_lb = 0;
    data_to_wb = 0;
    data_dropped = 0;
    compacks_done = 0;
    compack_with_data = 0;
    full_cycles = 0;
    avail_low_open = 0;
    reorder_count = 0;
    last_report = 0;
    draining = 1'b0;
    phase = PhaseMixed;
    clear_model();
    snp_send_valid = 1'b0;
    snp_send_op = kls_pkg::SnpInvalidate;
    snp_send_addr = '0;
    snp_send_targets = '0;
    snp_send_trk = '0;
    snp_send_to_wb = 1'b0;
    snp_send_wb_idx = '0;
    snp_ready = 1'b0;
    snp_ack_valid = 1'b0;
    snp_ack = '0;
    compack_expected = '0;

    repeat (ResetLength) @(negedge clk);
    rst_n = 1'b1;
    $display("tb_directory: reset released, %0d cores, %0d trackers", Cores, Trackers);

    for (cycle = 0; cycle < Cycles + DrainCycles; cycle++) begin
      @(negedge clk);

      // Choose the phase
      if (cycle < 8_000) begin
        phase = PhaseMixed;
      end else if (cycle < ResetCycle || cycle >= 19_000) begin
        phase = PhaseFullQueue;
      end else begin
        phase = PhaseOpenChannel;
      end
      draining = (cycle >= Cycles);

      // Reset in mid-traffic
      if (cycle == ResetCycle) begin
        rst_n = 1'b0;
        clear_model();
        snp_send_valid = 1'b0;
        snp_ack_valid = 1'b0;
        compack_expected = '0;
        #1;
        check_reset_outputs();
        $display("tb_directory: reset asserted at cycle %0d with traffic in flight", cycle);
        continue;
      end else if (cycle > ResetCycle && cycle < ResetCycle + ResetLength) begin
        check_reset_outputs();
        continue;
      end else if (cycle == ResetCycle + ResetLength) begin
        rst_n = 1'b1;

        // Send a snoop and a bad ack in the first cycle after reset
        void'(plan_snoop());
        s4_valid = 1'b1;
        snp_ack_valid = 1'b1;
        snp_ack = make_ack(trk_t'((s4_trk + 1) % Trackers), '0, kls_pkg::AckNoData);
        bad_sent[BadNoSnoop]++;
        expect_at(cycle + 2, '{error: 1'b1, default: '0});
        drive_push();
        s4_valid  = 1'b0;
        snp_ready = 1'b1;
        #1;
        check_outputs();
        check_avail();
        take_snoop();
        queue_count = queue_count + int'(snp_send_valid) - int'(snp_valid && snp_ready);
        continue;
      end

      // Drive this cycle's inputs
      apply_lb_writes();
      drive_push();
      s4_valid = 1'b0;
      drive_expectations();
      drive_ack();
      case (phase)
        PhaseMixed: snp_ready = chance(70);
        PhaseFullQueue: snp_ready = chance(20);
        default: snp_ready = 1'b1;
      endcase
      #1;

      check_outputs();
      check_avail();
      check_ages();

      // Reserve at S3 for a push in the next cycle
      want = !draining && ((phase == PhaseMixed) ? chance(50) : 1'b1);
      if (want && snp_avail) begin
        s4_valid = plan_snoop();
      end

      take_snoop();
      check(queue_count + int'(snp_send_valid) <= SnoopSlots, "snoop queue overflowed");
      queue_count = queue_count + int'(snp_send_valid) - int'(snp_valid && snp_ready);

      if (cycle - last_report >= 4_000) begin
        last_report = cycle;
        $display("tb_directory: cycle %0d, %0d snoops sent, %0d done, %0d errors", cycle,
                 snoops_sent, snoops_done, errors);
      end
    end

    // Every snoop and CompAck must have finished in the drain
    for (int unsigned index = 0; index < Trackers; index++) begin
      check(!busy[index], $sformatf("watchdog: tracker %0d still waits for acks", index));
    end
    check(expected.size() == 0, "watchdog: planned outputs never came");

    // The run must have reached every case
    check(
        snoops_done > 1_000 && data_to_lb > 100 && data_to_wb > 100 && data_dropped > 20 &&
          compack_with_data > 20 && compacks_done > 50,
        "too little traffic");
    for (int unsigned kind = 0; kind < BadKinds; kind++) begin
      check(bad_sent[kind] > 0 || (kind == BadUnknownId && TrackerIds == Trackers), $sformatf(
            "no bad ack of kind %0d", kind));
    end
    check(full_cycles > 100, "queue never filled");
    check(avail_low_open == 0, $sformatf(
          "snp_avail low for %0d cycles with the channel always ready", avail_low_open));
    check(reorder_count > 100, "acks never arrived out of order");

    $display("tb_directory: %0d snoops, %0d done, %0d data to line buffer, %0d to writeback",
             snoops_sent, snoops_done, data_to_lb, data_to_wb);
    $display("tb_directory: %0d data acks from cores that no owner pointer names, dropped",
             data_dropped);
    $display("tb_directory: %0d CompAcks (%0d with data), %0d cycles without a free slot",
             compacks_done, compack_with_data, full_cycles);
    $display(
        "tb_directory: bad acks: no snoop %0d, not targeted %0d, duplicate %0d, unknown id %0d",
        bad_sent[BadNoSnoop], bad_sent[BadNotTargeted], bad_sent[BadDuplicate],
        bad_sent[BadUnknownId]);
    $display("tb_directory: bad CompAcks: unexpected %0d, duplicate %0d",
             bad_sent[BadCompAckUnexpected], bad_sent[BadCompAckDuplicate]);
    if (errors == 0) begin
      $display("tb_directory: PASS");
    end else begin
      $error("tb_directory: FAIL, %0d checks failed", errors);
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (Cycles + DrainCycles + 1_000) @(posedge clk);
    $error("tb_directory: FAIL, cycle watchdog expired");
    $finish;
  end

endmodule
