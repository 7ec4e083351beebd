// Initialization sweep and command queue testbench
`include "kls_unit.svh"
`include "kls_types.svh"

module tb_delete;

  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall;
  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Sets = Cfg.sets;
  localparam int unsigned DrainCycles = 6;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned MaxRunCycles = 12;
  localparam longint unsigned WatchdogCycles = 40_000;

  // Clock, reset and cycle count
  `KLS_UNIT_CLOCK("tb_delete", 5, WatchdogCycles)

  // Device under test
  logic                       init_valid;
  set_t                       init_set;
  logic                       init_ready;
  logic                       init_done;
  logic                       maint_valid;
  kls_pkg::maint_cmd_t        maint_cmd;
  logic                       maint_ready;
  logic                       maint_rsp_valid;
  logic                [63:0] maint_rsp_data;
  logic                       run_valid;
  kls_pkg::maint_cmd_t        run_cmd;
  logic                       run_ready;
  logic                       run_done_valid;
  logic                [63:0] run_done_data;

  kls_delete #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .init_valid_o     (init_valid),
      .init_set_o       (init_set),
      .init_ready_i     (init_ready),
      .init_done_o      (init_done),
      .maint_valid_i    (maint_valid),
      .maint_cmd_i      (maint_cmd),
      .maint_ready_o    (maint_ready),
      .maint_rsp_valid_o(maint_rsp_valid),
      .maint_rsp_data_o (maint_rsp_data),
      .run_valid_o      (run_valid),
      .run_cmd_o        (run_cmd),
      .run_ready_i      (run_ready),
      .run_done_valid_i (run_done_valid),
      .run_done_data_i  (run_done_data)
  );

  // Check bookkeeping
  `KLS_UNIT_CASES("tb_delete", 20, cycle)

  // Reference state
  int unsigned                set_seen        [Sets];
  int unsigned                sets_sent;
  longint unsigned            last_set_cycle;
  longint unsigned            done_cycle;
  bit                         done_seen;
  kls_pkg::maint_cmd_t        commands        [   $];
  int unsigned                responses;
  int unsigned                early_responses;
  kls_pkg::maint_cmd_t        pending_cmd;
  bit                         pending;

  // Sequencer model: takes one command, answers after a random delay with a word of its own
  bit                         running;
  int unsigned                run_left;
  kls_pkg::maint_cmd_t        running_cmd;
  logic                [63:0] answers         [   $];
  int unsigned                ready_percent;
  int unsigned                runs;
  int unsigned                taken;

  // Answer of the sequencer model, random bits with the command in its low bits
  function automatic logic [63:0] model_answer(kls_pkg::maint_cmd_t command);
    logic [63:0] data;
    data = {$urandom, $urandom};
    data[9:0] = command.set;
    data[19:16] = command.way;
    data[25:24] = command.op;
    return data;
  endfunction

  function automatic kls_pkg::maint_cmd_t random_command();
    kls_pkg::maint_cmd_t command;
    command.op  = kls_pkg::maint_op_e'($urandom_range(3, 0));
    command.set = 10'($urandom);
    command.way = 4'($urandom);
    return command;
  endfunction

  // Reset, clearing the reference
  task automatic reset_dut(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    maint_valid = 1'b0;
    pending = 1'b0;
    commands.delete();
    for (int set = 0; set < Sets; set++) begin
      set_seen[set] = 0;
    end
    sets_sent = 0;
    done_seen = 1'b0;
    responses = 0;
    early_responses = 0;
    running = 1'b0;
    run_done_valid = 1'b0;
    answers.delete();
    runs = 0;
    taken = 0;
    maint_valid = 1'b1;
    maint_cmd = random_command();
    repeat (cycles) @(negedge clk);
    #1;
    check(!init_valid && !init_done && !maint_rsp_valid && !maint_ready && !run_valid,
          "outputs active in reset");
    maint_valid = 1'b0;
    rst_n = 1'b1;
  endtask

  // Advance one cycle
  // A command offered in pending is held until it is taken.
  task automatic step();
    @(negedge clk);
    maint_valid = pending;
    maint_cmd = pending_cmd;
    run_ready = $urandom_range(99, 0) < ready_percent;
    run_done_valid = 1'b0;
    if (running && run_left == 0) begin
      run_done_valid = 1'b1;
      run_done_data  = model_answer(running_cmd);
      answers.push_back(run_done_data);
      running = 1'b0;
    end else if (running) begin
      run_left--;
    end
    #1;

    // Commands reach the sequencer in order, one at a time, and only after the sweep
    if (run_valid) begin
      check(init_done, "command run during the sweep");
      check(!running && !run_done_valid, "second command offered before the first was answered");
      check(commands.size() > answers.size(), "command offered that was never queued");
    end
    if (run_valid && run_ready) begin
      kls_pkg::maint_cmd_t expected;
      expected = commands[answers.size()];
      runs++;
      check(run_cmd == expected, $sformatf("command %p run, %p expected", run_cmd, expected));
      running = 1'b1;
      running_cmd = run_cmd;
      run_left = $urandom_range(MaxRunCycles, 0);
    end

    // Follow the sweep
    if (init_valid && init_ready) begin
      check(!done_seen, "initialization op after init done");
      check(init_set == set_t'(sets_sent), $sformatf(
            "set %0d sent, expected %0d", init_set, sets_sent));
      set_seen[init_set]++;
      sets_sent++;
      last_set_cycle = cycle;
    end
    if (init_done && !done_seen) begin
      done_seen  = 1'b1;
      done_cycle = cycle;
    end
    check(!done_seen || init_done, "init done fell without reset");

    // Compare responses with the sequencer's answers in order, one cycle after each
    if (maint_rsp_valid) begin
      early_responses += int'(!init_done);
      if (answers.size() == 0 || commands.size() == 0) begin
        check(1'b0, "response with no answer from the sequencer");
      end else begin
        logic [63:0] expected;
        expected = answers.pop_front();
        void'(commands.pop_front());
        check(maint_rsp_data == expected, $sformatf(
              "response %h, expected %h", maint_rsp_data, expected));
      end
      responses++;
    end
    check(answers.size() <= 1, "sequencer answer not passed on in the next cycle");

    // A command is refused only when four wait in the queue
    // The queue frees a slot in the cycle after a command leaves it.
    if (maint_valid && !maint_ready && done_seen) begin
      check(
          taken - runs == QueueDepth || (run_valid && run_ready && taken - runs == QueueDepth - 1),
          $sformatf("command refused with %0d queued", taken - runs));
    end

    // Apply the command handshake
    if (maint_valid && maint_ready) begin
      commands.push_back(maint_cmd);
      pending = 1'b0;
      taken++;
    end
  endtask

  // Check that the sweep covered every set once and ended as specified
  task automatic check_sweep();
    int unsigned missed;
    int unsigned repeated;
    missed   = 0;
    repeated = 0;
    for (int set = 0; set < Sets; set++) begin
      missed += int'(set_seen[set] == 0);
      repeated += int'(set_seen[set] > 1);
    end
    check(missed == 0 && repeated == 0, $sformatf(
          "%0d sets missed and %0d sent twice", missed, repeated));
    check(done_seen && done_cycle == last_set_cycle + DrainCycles + 1, $sformatf(
          "init done in cycle %0d, last set in cycle %0d", done_cycle, last_set_cycle));
  endtask

  // The sweep covers every set once, and commands wait for it
  task automatic case_sweep_and_queue();
    int unsigned refused;
    kls_pkg::maint_cmd_t queued[$];
    begin_case("sweep with queued commands");
    reset_dut(3);

    // Fill the queue in the first cycles after reset
    refused = 0;
    for (int command = 0; command < QueueDepth + 1; command++) begin
      pending_cmd = random_command();
      pending = 1'b1;
      step();
      while (pending && refused < 50) begin
        refused++;
        step();
      end
      if (command == QueueDepth - 1) begin
        check(refused == 0, "queue refused a command before it was full");
      end
    end
    check(refused >= 50 && !init_done, "fifth command taken during the sweep");
    while (!done_seen) begin
      step();
    end
    run((QueueDepth + 1) * (MaxRunCycles + 4));
    check_sweep();
    check(early_responses == 0, $sformatf("%0d responses during the sweep", early_responses));
    check(responses == QueueDepth + 1 && commands.size() == 0, $sformatf(
          "%0d responses to %0d commands", responses, QueueDepth + 1));
    end_case();
  endtask

  // Commands after the sweep run as soon as the sequencer takes them
  task automatic case_after_sweep();
    int unsigned answered_before;
    begin_case("commands after the sweep");
    for (int command = 0; command < 50; command++) begin
      int unsigned waited;
      pending_cmd = random_command();
      pending = 1'b1;
      waited = 0;
      while ((pending || commands.size() != 0) && waited < 4 * MaxRunCycles) begin
        step();
        waited++;
      end
      check(!pending && commands.size() == 0, $sformatf(
            "command not answered within %0d cycles", 4 * MaxRunCycles));
      run($urandom_range(2, 0));
    end

    // Back-to-back commands fill the queue behind a slow sequencer, and none is lost
    answered_before = responses;
    for (int command = 0; command < 40; command++) begin
      pending_cmd = random_command();
      pending = 1'b1;
      step();
      while (pending) begin
        step();
      end
    end
    run(5 * (MaxRunCycles + 4));
    check(commands.size() == 0 && responses - answered_before == 40, $sformatf(
          "%0d of 40 commands answered", responses - answered_before));
    end_case();
  endtask

  // A reset in the sweep starts it again and drops queued commands
  task automatic case_reset_in_sweep();
    begin_case("reset in the sweep");
    reset_dut(2);
    pending_cmd = random_command();
    pending = 1'b1;
    run(300);
    reset_dut(1);
    check(commands.size() == 0, "reference not cleared");
    step();
    check(init_valid && init_set == '0, "sweep did not restart at set 0 in the first cycle");
    check(commands.size() == 0, "command taken in the first cycle after reset");
    pending_cmd = random_command();
    pending = 1'b1;
    while (!done_seen) begin
      step();
    end
    run(MaxRunCycles + 10);
    check_sweep();
    check(responses == 1 && commands.size() == 0 && early_responses == 0,
          "command of the second sweep not answered once after it");
    end_case();
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) step();
  endtask

  // Run every case
  initial begin
    init_ready = 1'b1;
    ready_percent = 70;
    run_ready = 1'b0;
    run_done_valid = 1'b0;
    run_done_data = '0;
    maint_valid = 1'b0;
    maint_cmd = '0;
    pending_cmd = '0;
    case_sweep_and_queue();
    case_after_sweep();
    case_reset_in_sweep();
    `KLS_UNIT_VERDICT("tb_delete")
  end

endmodule
