// Response and data output testbench
`include "kls_types.svh"

module tb_rsp_out;

`ifdef TB_FULL_BUILD
  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgFull;
`else
  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall;
`endif

  `KLS_CHANNEL_TYPES(Cfg)
  `KLS_SLICE_TYPES(Cfg)

  // Slot counts of the unit
  localparam int unsigned HitSlots = 4;
  localparam int unsigned RspSlots = 4;

  localparam int unsigned Trackers = Cfg.trackers;
  localparam int unsigned S3ToS5 = 2;
  localparam int unsigned Cycles = 24_000;
  localparam int unsigned StreamStart = 6_000;
  localparam int unsigned StarveStart = 9_000;
  localparam int unsigned ResetCycle = 15_000;
  localparam int unsigned ResetLength = 3;
  localparam int unsigned SqueezeEnd = 19_000;
  localparam int unsigned DrainCycles = 200;
  localparam int unsigned StreamWarmUp = 8;

  // Traffic phases
  typedef enum int unsigned {
    PhaseMixed,
    PhaseHitStream,
    PhaseStarve,
    PhaseSqueeze
  } phase_e;

  typedef struct {
    core_data_t      item;
    longint unsigned cycle;
  } data_plan_t;

  typedef struct {
    core_rsp_t       item;
    longint unsigned cycle;
  } rsp_plan_t;

  logic                clk = 1'b0;
  logic                rst_n = 1'b0;

  // Unit ports
  logic                data_avail;
  logic                rsp_avail;
  logic                data_reserve;
  logic                rsp_reserve;
  logic                hit_valid;
  kls_pkg::core_data_e hit_resp;
  logic                hit_no_alloc;
  core_t               hit_core;
  txn_t                hit_txn;
  trk_t                hit_trk;
  line_t               hit_data;
  poison_t             hit_poison;
  logic                rsp_valid;
  kls_pkg::core_rsp_e  rsp_type;
  core_t               rsp_core;
  txn_t                rsp_txn;
  trk_t                rsp_trk;
  logic                pull_valid;
  core_t               pull_core;
  txn_t                pull_txn;
  trk_t                pull_trk;
  logic                pull_ready;
  logic                miss_valid;
  kls_pkg::core_data_e miss_resp;
  logic                miss_no_alloc;
  core_t               miss_core;
  txn_t                miss_txn;
  trk_t                miss_trk;
  logic                miss_ready;
  trk_t                lb_trk;
  line_t               lb_data;
  poison_t             lb_poison;
  logic                core_rsp_valid;
  core_rsp_t           core_rsp;
  logic                core_rsp_ready;
  logic                core_data_valid;
  core_data_t          core_data;
  logic                core_data_ready;

  kls_rsp_out #(
      .Cfg        (Cfg),
      .core_rsp_t (core_rsp_t),
      .core_data_t(core_data_t)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .data_avail_o     (data_avail),
      .rsp_avail_o      (rsp_avail),
      .data_reserve_i   (data_reserve),
      .rsp_reserve_i    (rsp_reserve),
      .hit_valid_i      (hit_valid),
      .hit_resp_i       (hit_resp),
      .hit_no_alloc_i   (hit_no_alloc),
      .hit_core_i       (hit_core),
      .hit_txn_i        (hit_txn),
      .hit_trk_i        (hit_trk),
      .hit_data_i       (hit_data),
      .hit_poison_i     (hit_poison),
      .rsp_valid_i      (rsp_valid),
      .rsp_type_i       (rsp_type),
      .rsp_core_i       (rsp_core),
      .rsp_txn_i        (rsp_txn),
      .rsp_trk_i        (rsp_trk),
      .pull_valid_i     (pull_valid),
      .pull_core_i      (pull_core),
      .pull_txn_i       (pull_txn),
      .pull_trk_i       (pull_trk),
      .pull_ready_o     (pull_ready),
      .miss_valid_i     (miss_valid),
      .miss_resp_i      (miss_resp),
      .miss_no_alloc_i  (miss_no_alloc),
      .miss_core_i      (miss_core),
      .miss_txn_i       (miss_txn),
      .miss_trk_i       (miss_trk),
      .miss_ready_o     (miss_ready),
      .lb_trk_o         (lb_trk),
      .lb_data_i        (lb_data),
      .lb_poison_i      (lb_poison),
      .core_rsp_valid_o (core_rsp_valid),
      .core_rsp_o       (core_rsp),
      .core_rsp_ready_i (core_rsp_ready),
      .core_data_valid_o(core_data_valid),
      .core_data_o      (core_data),
      .core_data_ready_i(core_data_ready)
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
        $error("tb_rsp_out: cycle %0d: %s", cycle, message);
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

  function automatic kls_pkg::core_data_e random_data_resp();
    case (random_below(
        3
    ))
      0: return kls_pkg::DataShared;
      1: return kls_pkg::DataExclusive;
      default: return kls_pkg::DataUnique;
    endcase
  endfunction

  // Reference state of the pipeline, trackers and cores
  bit              hit_due               [longint unsigned];
  bit              rsp_due               [longint unsigned];
  data_plan_t      hits_expected         [       $];
  rsp_plan_t       rsps_expected         [       $];
  rsp_plan_t       pulls_expected        [       $];
  line_t           lb_model              [Trackers];
  poison_t         lb_poison_model       [Trackers];
  bit              miss_pending;
  longint unsigned miss_start;
  core_data_t      miss_item;
  bit              miss_taken;
  core_data_t      taken_item;
  int unsigned     hits_while_miss_waits;
  bit              pull_pending;
  core_rsp_t       pull_item;
  longint unsigned reserved_hits;
  longint unsigned appeared_hits;
  longint unsigned reserved_rsps;
  longint unsigned appeared_rsps;
  bit              data_stalled;
  core_data_t      data_held;
  bit              rsp_stalled;
  core_rsp_t       rsp_held;
  phase_e          phase;
  bit              draining;

  // Coverage of the run
  int unsigned     hits_sent;
  int unsigned     misses_sent;
  int unsigned     rsps_sent;
  int unsigned     pulls_sent;
  int unsigned     hit_latency           [       8];
  int unsigned     stream_cycles;
  int unsigned     stream_transfers;
  int unsigned     stream_refusals;
  int unsigned     miss_worst_hits;
  int unsigned     miss_worst_cycles;
  int unsigned     pull_worst_rsps;
  int unsigned     data_full_cycles;
  int unsigned     rsp_full_cycles;
  int unsigned     both_waiting;
  int unsigned     rsps_while_pull_waits;
  int unsigned     pulls_while_rsp_waits;
  int unsigned     rsp_worst_pulls;
  longint unsigned pull_start;

  function automatic void clear_model();
    hit_due.delete();
    rsp_due.delete();
    hits_expected.delete();
    rsps_expected.delete();
    pulls_expected.delete();
    miss_pending = 1'b0;
    miss_taken = 1'b0;
    pull_pending = 1'b0;
    reserved_hits = 0;
    appeared_hits = 0;
    reserved_rsps = 0;
    appeared_rsps = 0;
    data_stalled = 1'b0;
    rsp_stalled = 1'b0;
  endfunction

  function automatic void idle_inputs();
    data_reserve = 1'b0;
    rsp_reserve = 1'b0;
    hit_valid = 1'b0;
    rsp_valid = 1'b0;
    pull_valid = 1'b0;
    miss_valid = 1'b0;
  endfunction

  // Reserve slots at S3 for writes two cycles later
  function automatic void drive_reservations();
    bit want_hit;
    bit want_rsp;
    case (phase)
      PhaseMixed: begin
        want_hit = chance(60);
        want_rsp = chance(40);
      end
      PhaseHitStream: begin
        want_hit = 1'b1;
        want_rsp = 1'b0;
      end
      default: begin
        want_hit = 1'b1;
        want_rsp = 1'b1;
      end
    endcase
    data_reserve = !draining && want_hit && data_avail;
    rsp_reserve  = !draining && want_rsp && rsp_avail;
    if (data_reserve) begin
      hit_due[cycle+S3ToS5] = 1'b1;
    end
    if (rsp_reserve) begin
      rsp_due[cycle+S3ToS5] = 1'b1;
    end
    data_full_cycles += int'(!data_avail);
    rsp_full_cycles += int'(!rsp_avail);
  endfunction

  // Write S5 results reserved two cycles ago
  function automatic void drive_s5();
    core_data_t item;
    core_rsp_t  response;
    hit_valid = 1'b0;
    rsp_valid = 1'b0;
    if (hit_due.exists(cycle)) begin
      hit_due.delete(cycle);
      item.poison = poison_t'(random32());
      item.data = random_line();
      item.tracker = trk_t'(random_below(Trackers));
      item.txn_id = txn_t'(random32());
      item.core = core_t'(random32());
      item.no_alloc = chance(10);
      item.resp = random_data_resp();
      hit_valid = 1'b1;
      hit_resp = item.resp;
      hit_no_alloc = item.no_alloc;
      hit_core = item.core;
      hit_txn = item.txn_id;
      hit_trk = item.tracker;
      hit_data = item.data;
      hit_poison = item.poison;
      hits_expected.push_back('{item: item, cycle: cycle});
      hits_sent++;
    end
    if (rsp_due.exists(cycle)) begin
      rsp_due.delete(cycle);
      response = '0;
      response.tracker = trk_t'(random_below(Trackers));
      response.txn_id = txn_t'(random32());
      response.core = core_t'(random32());
      response.rsp = chance(50) ? kls_pkg::RspComp : kls_pkg::RspWbComp;
      rsp_valid = 1'b1;
      rsp_type = response.rsp;
      rsp_core = response.core;
      rsp_txn = response.txn_id;
      rsp_trk = response.tracker;
      rsps_expected.push_back('{item: response, cycle: cycle});
      rsps_sent++;
    end
  endfunction

  // Offer pulls, held until taken
  function automatic void drive_pull();
    bit start;
    case (phase)
      PhaseMixed: start = chance(25);
      PhaseHitStream: start = 1'b0;
      PhaseStarve: start = 1'b1;
      default: start = chance(50);
    endcase
    if (!pull_pending && start && !draining) begin
      pull_item = '0;
      pull_item.tracker = trk_t'(random_below(Trackers));
      pull_item.txn_id = txn_t'(random32());
      pull_item.core = core_t'(random32());
      pull_item.rsp = kls_pkg::RspPull;
      pull_pending = 1'b1;
    end
    pull_valid = pull_pending;
    pull_core  = pull_item.core;
    pull_txn   = pull_item.txn_id;
    pull_trk   = pull_item.tracker;
  endfunction

  // Offer a miss line, held until taken
  function automatic void drive_miss();
    bit start;
    case (phase)
      PhaseMixed: start = chance(20);
      PhaseHitStream: start = 1'b0;
      PhaseStarve: start = 1'b1;
      default: start = chance(40);
    endcase
    if (!miss_pending && start && !draining) begin
      miss_item.poison = poison_t'(random32());
      miss_item.data = random_line();
      miss_item.tracker = trk_t'(random_below(Trackers));
      miss_item.txn_id = txn_t'(random32());
      miss_item.core = core_t'(random32());
      miss_item.no_alloc = chance(10);
      miss_item.resp = random_data_resp();
      lb_model[miss_item.tracker] = miss_item.data;
      lb_poison_model[miss_item.tracker] = miss_item.poison;
      miss_pending = 1'b1;
      miss_start = cycle;
      hits_while_miss_waits = 0;
    end
    miss_valid = miss_pending;
    miss_resp = miss_item.resp;
    miss_no_alloc = miss_item.no_alloc;
    miss_core = miss_item.core;
    miss_txn = miss_item.txn_id;
    miss_trk = miss_item.tracker;
  endfunction

  // Check the data channel, where a new transfer appears after a load
  function automatic void check_data_channel();
    bit appeared;
    data_plan_t head;
    if (data_stalled) begin
      check(core_data_valid && core_data == data_held, "data transfer changed while stalled");
    end
    appeared = core_data_valid && !data_stalled;

    // A miss taken in the last cycle must be the new transfer
    if (miss_taken) begin
      check(appeared && core_data == taken_item,
            "miss line not loaded one cycle after it was taken");
      miss_taken = 1'b0;
      misses_sent++;
    end else if (appeared) begin
      check(hits_expected.size() != 0, "data transfer that was never sent");
      if (hits_expected.size() != 0) begin
        head = hits_expected.pop_front();
        check(core_data == head.item, $sformatf(
              "hit data for tracker %0d, expected tracker %0d or wrong line",
              core_data.tracker,
              head.item.tracker
              ));
        hit_latency[(cycle-head.cycle>7)?7 : cycle-head.cycle]++;
        appeared_hits++;
        if (miss_pending && miss_start < cycle) begin
          hits_while_miss_waits++;
        end
      end
    end

    data_stalled = core_data_valid && !core_data_ready;
    data_held = core_data;
  endfunction

  // Check the response channel
  function automatic void check_rsp_channel();
    bit appeared;
    rsp_plan_t head;
    if (rsp_stalled) begin
      check(core_rsp_valid && core_rsp == rsp_held, "response changed while stalled");
    end
    appeared = core_rsp_valid && !rsp_stalled;
    if (appeared) begin
      if (core_rsp.rsp == kls_pkg::RspPull) begin
        check(pulls_expected.size() != 0 && core_rsp == pulls_expected[0].item, $sformatf(
              "pull for tracker %0d out of order or never sent", core_rsp.tracker));
        if (rsps_expected.size() != 0 && rsps_expected[0].cycle < cycle) begin
          pulls_while_rsp_waits++;
        end
        if (pulls_expected.size() != 0) begin
          void'(pulls_expected.pop_front());
          if (rsps_while_pull_waits > pull_worst_rsps) begin
            pull_worst_rsps = rsps_while_pull_waits;
          end
          rsps_while_pull_waits = 0;
        end
      end else begin
        check(rsps_expected.size() != 0 && core_rsp == rsps_expected[0].item, $sformatf(
              "completion for tracker %0d out of order or never sent", core_rsp.tracker));
        if (rsps_expected.size() != 0) begin
          void'(rsps_expected.pop_front());
          appeared_rsps++;
          if (pulls_while_rsp_waits > rsp_worst_pulls) begin
            rsp_worst_pulls = pulls_while_rsp_waits;
          end
          pulls_while_rsp_waits = 0;
          if (pulls_expected.size() != 0) begin
            rsps_while_pull_waits++;
          end
        end
      end
    end
    rsp_stalled = core_rsp_valid && !core_rsp_ready;
    rsp_held = core_rsp;
  endfunction

  // Check the slot offers against slots reserved and not yet loaded for output
  function automatic void check_avail();
    check(data_avail == ((reserved_hits - appeared_hits) < HitSlots), $sformatf(
          "data_avail %b with %0d hit slots in use", data_avail, reserved_hits - appeared_hits));
    check(rsp_avail == ((reserved_rsps - appeared_rsps) < RspSlots), $sformatf(
          "rsp_avail %b with %0d completion slots in use", rsp_avail, reserved_rsps - appeared_rsps
          ));
  endfunction

  // Record the handshakes of the coming edge
  function automatic void take_handshakes();
    if (miss_valid && miss_ready) begin
      check(lb_trk == miss_trk, "line buffer read for the wrong tracker");
      if (hits_while_miss_waits > miss_worst_hits) begin
        miss_worst_hits = hits_while_miss_waits;
      end
      if (cycle - miss_start > miss_worst_cycles && phase != PhaseSqueeze && phase != PhaseMixed)
      begin
        miss_worst_cycles = int'(cycle - miss_start);
      end
      miss_pending = 1'b0;
      miss_taken   = 1'b1;
      taken_item   = miss_item;
    end
    if (miss_valid && !miss_ready && hits_expected.size() != 0 &&
        (core_data_ready || !core_data_valid)) begin
      both_waiting++;
    end
    if (pull_valid && pull_ready) begin
      pulls_expected.push_back('{item: pull_item, cycle: cycle});
      pull_pending = 1'b0;
      pulls_sent++;
      pull_start = cycle;
    end
    reserved_hits += longint'(data_reserve);
    reserved_rsps += longint'(rsp_reserve);
  endfunction

  // Hit stream with ready held high: one transfer every cycle
  function automatic void check_stream();
    if (phase != PhaseHitStream || cycle < StreamStart + StreamWarmUp) begin
      return;
    end
    stream_cycles++;
    stream_transfers += int'(core_data_valid && core_data_ready);
    stream_refusals += int'(!data_avail);
  endfunction

  // Run the phases
  initial begin
    int unsigned seed;
    int unsigned last_report;
    // Seed from the simulator, or from +seed=N to get the same stimulus on every simulator
    rng_state = $urandom();
    if ($value$plusargs("seed=%d", seed)) begin
      rng_state = seed;
    end
    if (rng_state == 0) begin
      rng_state = 32'h5a17_c3e9;
    end
    hits_sent = 0;
    misses_sent = 0;
    rsps_sent = 0;
    pulls_sent = 0;
    stream_cycles = 0;
    stream_transfers = 0;
    stream_refusals = 0;
    miss_worst_hits = 0;
    miss_worst_cycles = 0;
    pull_worst_rsps = 0;
    rsps_while_pull_waits = 0;
    pulls_while_rsp_waits = 0;
    rsp_worst_pulls = 0;
    data_full_cycles = 0;
    rsp_full_cycles = 0;
    both_waiting = 0;
    last_report = 0;
    for (int unsigned index = 0; index < 8; index++) begin
      hit_latency[index] = 0;
    end
    for (int unsigned index = 0; index < Trackers; index++) begin
      lb_model[index] = '0;
      lb_poison_model[index] = '0;
    end
    clear_model();
    idle_inputs();
    hit_resp = kls_pkg::DataShared;
    hit_no_alloc = 1'b0;
    hit_core = '0;
    hit_txn = '0;
    hit_trk = '0;
    hit_data = '0;
    hit_poison = '0;
    rsp_type = kls_pkg::RspComp;
    rsp_core = '0;
    rsp_txn = '0;
    rsp_trk = '0;
    pull_core = '0;
    pull_txn = '0;
    pull_trk = '0;
    miss_resp = kls_pkg::DataShared;
    miss_no_alloc = 1'b0;
    miss_core = '0;
    miss_txn = '0;
    miss_trk = '0;
    lb_data = '0;
    lb_poison = '0;
    core_rsp_ready = 1'b0;
    core_data_ready = 1'b0;
    phase = PhaseMixed;
    draining = 1'b0;

    repeat (ResetLength) @(negedge clk);
    rst_n = 1'b1;
    $display("tb_rsp_out: reset released, %0d hit slots and %0d completion slots", HitSlots,
             RspSlots);

    for (cycle = 0; cycle < Cycles + DrainCycles; cycle++) begin
      @(negedge clk);

      // Choose the phase
      if (cycle < StreamStart) begin
        phase = PhaseMixed;
      end else if (cycle < StarveStart) begin
        phase = PhaseHitStream;
      end else if (cycle < ResetCycle) begin
        phase = PhaseStarve;
      end else if (cycle < SqueezeEnd) begin
        phase = PhaseSqueeze;
      end else begin
        phase = PhaseMixed;
      end
      draining = (cycle >= Cycles);

      // Reset in mid-traffic
      if (cycle == ResetCycle) begin
        rst_n = 1'b0;
        clear_model();
        idle_inputs();
        #1;
        check(!core_data_valid && !core_rsp_valid && data_avail && rsp_avail,
              "outputs not idle in reset");
        $display("tb_rsp_out: reset asserted at cycle %0d with traffic in flight", cycle);
        continue;
      end else if (cycle > ResetCycle && cycle < ResetCycle + ResetLength) begin
        check(!core_data_valid && !core_rsp_valid && data_avail && rsp_avail,
              "outputs not idle in reset");
        continue;
      end else if (cycle == ResetCycle + ResetLength) begin
        rst_n = 1'b1;
        $display("tb_rsp_out: reset released, traffic resumes at once");
      end

      // Drive this cycle's inputs
      drive_s5();
      drive_reservations();
      drive_pull();
      drive_miss();
      case (phase)
        PhaseMixed: begin
          core_data_ready = chance(70);
          core_rsp_ready  = chance(70);
        end
        PhaseHitStream: begin
          core_data_ready = 1'b1;
          core_rsp_ready  = 1'b1;
        end
        PhaseStarve: begin
          core_data_ready = chance(85);
          core_rsp_ready  = chance(85);
        end
        default: begin
          core_data_ready = chance(25);
          core_rsp_ready  = chance(25);
        end
      endcase
      if (draining) begin
        core_data_ready = 1'b1;
        core_rsp_ready  = 1'b1;
      end
      #1;

      // Answer the line-buffer read
      lb_data   = lb_model[lb_trk];
      lb_poison = lb_poison_model[lb_trk];
      #1;

      check_data_channel();
      check_rsp_channel();
      check_avail();
      check_stream();
      take_handshakes();

      // Scramble a line once it was taken, to catch a late read
      if (miss_taken) begin
        lb_model[miss_item.tracker] = random_line();
      end

      if (cycle - last_report >= 4_000) begin
        last_report = int'(cycle);
        $display("tb_rsp_out: cycle %0d, %0d hits, %0d misses, %0d completions, %0d pulls", cycle,
                 hits_sent, misses_sent, rsps_sent, pulls_sent);
      end
    end

    // Everything sent must have left
    check(
        hits_expected.size() == 0 && rsps_expected.size() == 0 && pulls_expected.size() == 0 &&
          !miss_pending && !pull_pending,
        $sformatf(
        "watchdog: %0d hits, %0d completions, %0d pulls never left, miss waiting %b",
        hits_expected.size(),
        rsps_expected.size(),
        pulls_expected.size(),
        miss_pending
        ));

    // Throughput, starvation and coverage
    check(stream_cycles > 1_000 && stream_transfers == stream_cycles && stream_refusals == 0,
          $sformatf(
          "hit stream: %0d transfers and %0d refused reservations in %0d cycles",
          stream_transfers,
          stream_refusals,
          stream_cycles
          ));
    check(miss_worst_hits <= 1, $sformatf(
          "a miss line waited while %0d hits went out", miss_worst_hits));
    check(pull_worst_rsps <= 2, $sformatf(
          "a pull waited while %0d completions went out", pull_worst_rsps));
    check(rsp_worst_pulls <= 2, $sformatf(
          "a completion waited while %0d pulls went out", rsp_worst_pulls));
    check(hits_sent > 5_000 && misses_sent > 1_000 && rsps_sent > 3_000 && pulls_sent > 1_000,
          "too little traffic");
    check(both_waiting > 500 && data_full_cycles > 100 && rsp_full_cycles > 100,
          "arbitration or full buffers never reached");
    check(hit_latency[1] > 0 && (hit_latency[2] + hit_latency[3] + hit_latency[4]) > 0,
          "hits never took both the direct and the buffered path");

    $display("tb_rsp_out: %0d hits, %0d misses, %0d completions, %0d pulls", hits_sent,
             misses_sent, rsps_sent, pulls_sent);
    $display("tb_rsp_out: hit stream %0d transfers in %0d cycles, %0d refused reservations",
             stream_transfers, stream_cycles, stream_refusals);
    $display("tb_rsp_out: worst miss wait %0d hits (%0d cycles), worst pull wait %0d completions",
             miss_worst_hits, miss_worst_cycles, pull_worst_rsps);
    $display("tb_rsp_out: worst completion wait %0d pulls", rsp_worst_pulls);
    $display("tb_rsp_out: hit latency from S5, 1 to 7+ cycles: %0d %0d %0d %0d %0d %0d %0d",
             hit_latency[1], hit_latency[2], hit_latency[3], hit_latency[4], hit_latency[5],
             hit_latency[6], hit_latency[7]);
    if (errors == 0) begin
      $display("tb_rsp_out: PASS");
    end else begin
      $error("tb_rsp_out: FAIL, %0d checks failed", errors);
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (Cycles + DrainCycles + 1_000) @(posedge clk);
    $error("tb_rsp_out: FAIL, cycle watchdog expired");
    $finish;
  end

endmodule
