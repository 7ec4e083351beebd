// I/O response unit testbench
`include "kls_types.svh"
`include "kls_unit.svh"

module tb_io_rsp;

  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall;
  localparam int unsigned Trackers = Cfg.trackers;
  localparam int unsigned RandomCycles = 20_000;

  `KLS_CHANNEL_TYPES(Cfg)
  `KLS_UNIT_CLOCK("tb_io_rsp", 5, 100_000)
  `KLS_UNIT_CASES("tb_io_rsp", 20, cycle)

  typedef logic [kls_pkg::tracker_width(Cfg)-1:0] trk_t;
  typedef logic [Trackers-1:0] trk_vec_t;

  // Device under test
  trk_vec_t                     pull_open;
  trk_vec_t                     comp_open;
  trk_vec_t                     send_open;
  logic     [Trackers-1:0][7:0] txn;
  trk_vec_t                     pull_mask;
  trk_vec_t                     comp_mask;
  trk_vec_t                     send_mask;
  trk_t                         lb_trk;
  logic     [      1023:0]      lb_data;
  logic     [         3:0]      lb_poison;
  logic                         rsp_valid;
  io_rsp_t                      rsp;
  logic                         rsp_ready;

  kls_io_rsp #(
      .Cfg     (Cfg),
      .io_rsp_t(io_rsp_t)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .pull_open_i   (pull_open),
      .comp_open_i   (comp_open),
      .send_open_i   (send_open),
      .txn_i         (txn),
      .pull_mask_o   (pull_mask),
      .comp_mask_o   (comp_mask),
      .send_mask_o   (send_mask),
      .lb_trk_o      (lb_trk),
      .lb_data_i     (lb_data),
      .lb_poison_i   (lb_poison),
      .io_rsp_valid_o(rsp_valid),
      .io_rsp_o      (rsp),
      .io_rsp_ready_i(rsp_ready)
  );

  // Line buffer model: every tracker's line is a function of its id
  logic [1023:0] lines  [Trackers];
  logic [   3:0] poisons[Trackers];

  assign lb_data   = (int'(lb_trk) < int'(Trackers)) ? lines[lb_trk] : '0;
  assign lb_poison = (int'(lb_trk) < int'(Trackers)) ? poisons[lb_trk] : '0;

  // Reference state of the message on the channel
  bit               busy;
  io_rsp_t          held;
  int               beat;
  int               last_transfer;
  int               messages;
  int               idle_waits;
  bit               rsp_ready_steady;
  bit               released;
  trk_t             released_trk;
  kls_pkg::io_rsp_e released_kind;

  // Rotation model: the tracker of the last message and the offers seen at the last load
  int               last_picked;
  bit               pick_due;
  trk_vec_t         pick_candidates;

  // Wait of each offer: cycle it fell due and the trackers that started a message since
  // Allow one cycle to offer from an idle channel and a line for every other tracker
  localparam int unsigned WaitBound = 1 + 4 * (Trackers - 1);

  bit       waiting      [Trackers];
  int       due_cycle    [Trackers];
  trk_vec_t ahead        [Trackers];
  int       longest_wait;
  int       most_ahead;
  int       data_beats;

  // The tracker drops its offer at the edge of the last transfer
  task automatic next_cycle();
    @(negedge clk);
    if (released) begin
      pull_open[released_trk] &= !(released_kind == kls_pkg::IoRspPull);
      comp_open[released_trk] &= !(released_kind == kls_pkg::IoRspComp);
      send_open[released_trk] &= !(released_kind == kls_pkg::IoRspData);
      released = 1'b0;
    end
  endtask

  task automatic reset_dut();
    pull_open = '0;
    comp_open = '0;
    send_open = '0;
    rsp_ready = 1'b0;
    for (int index = 0; index < int'(Trackers); index++) begin
      txn[index] = 8'($urandom);
      lines[index] = {32{$urandom}};
      poisons[index] = 4'($urandom);
    end
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    busy = 1'b0;
    released = 1'b0;
    beat = 0;
    messages = 0;
    idle_waits = 0;
    last_picked = -1;
    pick_due = 1'b0;
    longest_wait = 0;
    most_ahead = 0;
    data_beats = 0;
    for (int index = 0; index < int'(Trackers); index++) begin
      waiting[index] = 1'b0;
    end
    @(negedge clk);
  endtask

  // Give the first candidate after the last picked tracker, wrapping at the top
  function automatic int rotation_pick(trk_vec_t candidates);
    for (int step = 1; step <= int'(Trackers); step++) begin
      int index;
      index = (last_picked + step) % int'(Trackers);
      if (candidates[index]) begin
        return index;
      end
    end
    return -1;
  endfunction

  // Note the offers that fell due this cycle
  task automatic note_offers();
    trk_vec_t offers;
    offers = pull_open | comp_open | send_open;
    for (int index = 0; index < int'(Trackers); index++) begin
      if (offers[index] && !waiting[index] && !(busy && int'(held.tracker) == index)) begin
        waiting[index] = 1'b1;
        due_cycle[index] = int'(cycle);
        ahead[index] = '0;
      end
      if (waiting[index] && rsp_ready_steady) begin
        check(int'(cycle) - due_cycle[index] <= int'(WaitBound), $sformatf(
              "tracker %0d still waits after %0d cycles", index, WaitBound));
      end
    end
  endtask

  // Check the pick, the rotation and the wait of a message that starts
  task automatic check_start(trk_t trk);
    int expected;
    int count;
    if (pick_due) begin
      expected = rotation_pick(pick_candidates);
      if (last_picked < 0) begin
        check(pick_candidates[trk], $sformatf("first pick %0d was not offered", trk));
      end else begin
        check(int'(trk) == expected, $sformatf(
              "tracker %0d picked after %0d, rotation gives %0d", trk, last_picked, expected));
      end
    end else begin
      check(1'b0, $sformatf("tracker %0d started where no pick was due", trk));
    end
    last_picked = int'(trk);
    for (int index = 0; index < int'(Trackers); index++) begin
      if (waiting[index] && index != int'(trk)) begin
        check(!ahead[index][trk], $sformatf(
              "tracker %0d sent a second message while tracker %0d waited", trk, index));
        ahead[index][trk] = 1'b1;
      end
    end
    check(waiting[trk], $sformatf("tracker %0d started a message that was not due", trk));
    if (waiting[trk]) begin
      count = $countones(ahead[trk]);
      most_ahead = (count > most_ahead) ? count : most_ahead;
      if (rsp_ready_steady) begin
        longest_wait = (int'(cycle) - due_cycle[trk] > longest_wait) ?
            int'(cycle) - due_cycle[trk] : longest_wait;
        check(int'(cycle) - due_cycle[trk] <= int'(WaitBound), $sformatf(
              "tracker %0d waited %0d cycles, over the bound of %0d",
              trk,
              int'(cycle) - due_cycle[trk],
              WaitBound
              ));
      end
      waiting[trk] = 1'b0;
    end
  endtask

  // Check one cycle, just before the edge
  task automatic check_cycle();
    bit       transfer;
    bit       finish;
    trk_t     trk;
    trk_vec_t offers;
    #1;
    note_offers();
    transfer = rsp_valid && rsp_ready;
    finish   = 1'b0;
    offers   = pull_open | comp_open | send_open;
    check(pull_mask == '0 || (transfer && rsp.rsp == kls_pkg::IoRspPull),
          "pull mask without a pull");
    check(comp_mask == '0 || (transfer && rsp.rsp == kls_pkg::IoRspComp),
          "completion mask without one");
    check(send_mask == '0 || (transfer && rsp.rsp == kls_pkg::IoRspData && rsp.beat == 2'd3),
          "line mask before the last beat");
    if (!rsp_valid) begin
      check(!busy, "valid withdrawn before its transfer");
      check(!pick_due, "idle cycle while a message was due");
      if (offers != '0) begin
        idle_waits++;
      end
      pick_due = offers != '0;
      pick_candidates = offers;
      return;
    end
    trk = rsp.tracker;
    if (busy) begin
      check(rsp.rsp == held.rsp && rsp.tracker == held.tracker && rsp.txn_id == held.txn_id,
            "message changed before its transfer");
      if (held.rsp == kls_pkg::IoRspData) begin
        check(int'(rsp.beat) == beat, $sformatf("beat %0d where %0d was due", rsp.beat, beat));
      end
    end else begin
      check(
          rsp.rsp == kls_pkg::IoRspData ? send_open[trk] :
            rsp.rsp == kls_pkg::IoRspComp ? comp_open[trk] : pull_open[trk],
          $sformatf("message %0d for tracker %0d that offers none", rsp.rsp, trk));
      check(rsp.rsp != kls_pkg::IoRspData || rsp.beat == 2'd0, "a line starts past beat 0");
      check_start(trk);
      busy = 1'b1;
      held = rsp;
      beat = 0;
    end
    check(rsp.txn_id == txn[trk], "txn id of another tracker");
    if (rsp.rsp == kls_pkg::IoRspData) begin
      check(
          rsp.data == lines[trk][256*rsp.beat+:256] && rsp.poison == poisons[trk][rsp.beat] &&
            rsp.last == (rsp.beat == 2'd3),
          $sformatf("beat %0d of tracker %0d carries other data", rsp.beat, trk));
      if (transfer && busy && beat > 0) begin
        check(last_transfer == int'(cycle) - 1 || !rsp_ready_steady,
              "beats of a line not back to back");
      end
    end else begin
      check(rsp.data == '0 && rsp.beat == '0 && !rsp.last && !rsp.poison,
            "a dataless response carries beat fields");
    end
    if (transfer) begin
      last_transfer = int'(cycle);
      data_beats += int'(rsp.rsp == kls_pkg::IoRspData);
      if (rsp.rsp != kls_pkg::IoRspData || rsp.beat == 2'd3) begin
        finish = 1'b1;
        check((pull_mask | comp_mask | send_mask) == (Trackers'(1) << trk),
              "the last transfer did not release its tracker");
        busy = 1'b0;
        messages++;
        released = 1'b1;
        released_trk = trk;
        released_kind = rsp.rsp;
      end else begin
        beat++;
      end
    end

    // Expect the next pick from every other tracker's offer
    pick_due = finish && (offers & ~(Trackers'(1) << trk)) != '0;
    pick_candidates = offers & ~(Trackers'(1) << trk);
  endtask

  task automatic run(int cycles, int offer_percent, int ready_percent);
    for (int step = 0; step < cycles; step++) begin
      if ($urandom_range(99) < offer_percent) begin
        int trk;
        trk = $urandom_range(Trackers - 1);
        if (!(busy && held.tracker == trk_t'(trk))) begin
          case ($urandom_range(
              2
          ))
            0: pull_open[trk] = 1'b1;
            1: comp_open[trk] = 1'b1;
            default: send_open[trk] = 1'b1;
          endcase
        end
      end
      rsp_ready = ($urandom_range(99) < ready_percent);
      check_cycle();
      next_cycle();
    end
  endtask

  // Offer a message of the given kind on every idle tracker
  task automatic run_flood(int cycles, bit lines_only, int ready_percent);
    for (int step = 0; step < cycles; step++) begin
      for (int index = 0; index < int'(Trackers); index++) begin
        if (!pull_open[index] && !comp_open[index] && !send_open[index]) begin
          case (lines_only ? 2 : $urandom_range(
              2
          ))
            0: pull_open[index] = 1'b1;
            1: comp_open[index] = 1'b1;
            default: send_open[index] = 1'b1;
          endcase
        end
      end
      rsp_ready = ($urandom_range(99) < ready_percent);
      check_cycle();
      next_cycle();
    end
  endtask

  // Drain what is left with the channel ready
  task automatic drain(int cycles);
    rsp_ready = 1'b1;
    for (int step = 0; step < cycles; step++) begin
      check_cycle();
      next_cycle();
    end
    check(pull_open == '0 && comp_open == '0 && send_open == '0,
          "messages left unsent after the drain");
  endtask

  task automatic case_back_to_back();
    int first_cycle;
    begin_case("back_to_back");
    reset_dut();
    rsp_ready_steady = 1'b1;
    rsp_ready = 1'b1;
    send_open[4] = 1'b1;
    send_open[30] = 1'b1;
    pull_open[7] = 1'b1;
    pull_open[12] = 1'b1;
    comp_open[20] = 1'b1;
    first_cycle = int'(cycle) + 1;
    for (int step = 0; step < 16; step++) begin
      check_cycle();
      next_cycle();
    end
    $display("tb_io_rsp: %0d messages, last transfer %0d cycles after the first", messages,
             last_transfer - first_cycle);
    check(messages == 5 && last_transfer - first_cycle == 10, $sformatf(
          "5 messages of 11 transfers took %0d cycles", last_transfer - first_cycle + 1));
    end_case();
  endtask

  task automatic case_rotation_wrap();
    begin_case("rotation_wrap");
    reset_dut();
    rsp_ready_steady = 1'b1;
    rsp_ready = 1'b1;
    pull_open[Trackers-1] = 1'b1;
    comp_open[0] = 1'b1;
    pull_open[1] = 1'b1;
    for (int step = 0; step < 4; step++) begin
      check_cycle();
      next_cycle();
    end

    // Offer below and above the last picked tracker, so the pick must wrap
    for (int round = 0; round < 200; round++) begin
      int below;
      int above;
      if (last_picked > 0 && last_picked < int'(Trackers) - 1 && !busy) begin
        below = $urandom_range(last_picked - 1);
        above = $urandom_range(int'(Trackers) - 1, last_picked + 1);
        pull_open[below] = 1'b1;
        comp_open[above] = 1'b1;
      end else begin
        send_open[$urandom_range(Trackers-1)] = 1'b1;
      end
      rsp_ready = $urandom_range(3) != 0;
      rsp_ready_steady = 1'b0;
      check_cycle();
      next_cycle();
    end
    drain(400);
    end_case();
  endtask

  task automatic case_flood_lines();
    int start_cycle;
    int start_beats;
    begin_case("flood_lines");
    reset_dut();
    rsp_ready_steady = 1'b1;
    run_flood(100, 1'b1, 100);
    start_cycle = int'(cycle);
    start_beats = data_beats;
    run_flood(4000, 1'b1, 100);
    $display("tb_io_rsp: I/O read bandwidth %0d beats in %0d cycles, longest wait %0d cycles",
             data_beats - start_beats, int'(cycle) - start_cycle, longest_wait);
    check(data_beats - start_beats == int'(cycle) - start_cycle,
          "lines of a flood not sent back to back");
    check(longest_wait == int'(WaitBound), $sformatf(
          "longest wait %0d cycles where a full flood of lines gives %0d", longest_wait, WaitBound
          ));
    drain(300);
    end_case();
  endtask

  task automatic case_flood_mixed();
    begin_case("flood_mixed");
    reset_dut();
    rsp_ready_steady = 1'b1;
    run_flood(RandomCycles, 1'b0, 100);
    $display("tb_io_rsp: %0d messages, longest wait %0d cycles (bound %0d), at most %0d ahead",
             messages, longest_wait, WaitBound, most_ahead);
    drain(300);
    end_case();
  endtask

  task automatic case_flood_backpressure();
    begin_case("flood_backpressure");
    reset_dut();
    rsp_ready_steady = 1'b0;
    run_flood(RandomCycles, 1'b0, 50);
    $display("tb_io_rsp: %0d messages, at most %0d messages of other trackers ahead", messages,
             most_ahead);
    check(most_ahead <= int'(Trackers) - 1, "more messages ahead than other trackers");
    drain(600);
    end_case();
  endtask

  task automatic case_one_line();
    begin_case("one_line");
    reset_dut();
    rsp_ready_steady = 1'b1;
    send_open[9] = 1'b1;
    rsp_ready = 1'b1;
    for (int step = 0; step < 10; step++) begin
      check_cycle();
      next_cycle();
    end
    check(messages == 1 && send_open == '0, $sformatf("%0d messages sent for one line", messages));
    end_case();
  endtask

  task automatic case_random_backpressure();
    begin_case("random_backpressure");
    reset_dut();
    rsp_ready_steady = 1'b0;
    run(RandomCycles, 20, 60);
    run(2000, 0, 100);
    check(pull_open == '0 && comp_open == '0 && send_open == '0,
          "messages left unsent after the drain");
    $display("tb_io_rsp: %0d messages sent", messages);
    check(messages > 1000, "too few messages sent");
    end_case();
  endtask

  initial begin
    case_one_line();
    case_random_backpressure();
    case_back_to_back();
    case_rotation_wrap();
    case_flood_lines();
    case_flood_mixed();
    case_flood_backpressure();
    `KLS_UNIT_VERDICT("tb_io_rsp")
  end

endmodule
