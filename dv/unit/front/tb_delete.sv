// Initialization sweep testbench
`include "kls_unit.svh"
`include "kls_types.svh"

module tb_delete;

  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall;
  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Sets = Cfg.sets;
  localparam int unsigned DrainCycles = 6;
  localparam int unsigned QueueDepth = 4;
  localparam longint unsigned WatchdogCycles = 20_000;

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
      .maint_rsp_data_o (maint_rsp_data)
  );

  // Check bookkeeping
  `KLS_UNIT_CASES("tb_delete", 20, cycle)

  // Reference state
  int unsigned         set_seen        [Sets];
  int unsigned         sets_sent;
  longint unsigned     last_set_cycle;
  longint unsigned     done_cycle;
  bit                  done_seen;
  kls_pkg::maint_cmd_t commands        [   $];
  int unsigned         responses;
  int unsigned         early_responses;
  kls_pkg::maint_cmd_t pending_cmd;
  bit                  pending;

  // Expected answer to a command that is not served
  function automatic logic [63:0] not_served(kls_pkg::maint_cmd_t command);
    logic [63:0] data;
    data = '0;
    data[63] = 1'b1;
    data[9:0] = command.set;
    data[19:16] = command.way;
    data[25:24] = command.op;
    return data;
  endfunction

  function automatic kls_pkg::maint_cmd_t random_command();
    kls_pkg::maint_cmd_t command;
    command.op  = kls_pkg::maint_op_e'($urandom_range(2, 0));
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
    maint_valid = 1'b1;
    maint_cmd = random_command();
    repeat (cycles) @(negedge clk);
    #1;
    check(!init_valid && !init_done && !maint_rsp_valid && !maint_ready, "outputs active in reset");
    maint_valid = 1'b0;
    rst_n = 1'b1;
  endtask

  // Advance one cycle
  // A command offered in pending is held until it is taken.
  task automatic step();
    @(negedge clk);
    maint_valid = pending;
    maint_cmd   = pending_cmd;
    #1;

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

    // Compare responses with the commands in order
    if (maint_rsp_valid) begin
      early_responses += int'(!init_done);
      if (commands.size() == 0) begin
        check(1'b0, "response with no command");
      end else begin
        kls_pkg::maint_cmd_t command;
        command = commands.pop_front();
        check(maint_rsp_data == not_served(command), $sformatf(
              "response %h, expected %h", maint_rsp_data, not_served(command)));
      end
      responses++;
    end

    // Apply the command handshake
    if (maint_valid && maint_ready) begin
      commands.push_back(maint_cmd);
      pending = 1'b0;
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
    run(20);
    check_sweep();
    check(early_responses == 0, $sformatf("%0d responses during the sweep", early_responses));
    check(responses == QueueDepth + 1 && commands.size() == 0, $sformatf(
          "%0d responses to %0d commands", responses, QueueDepth + 1));
    end_case();
  endtask

  // Commands after the sweep are answered at once
  task automatic case_after_sweep();
    begin_case("commands after the sweep");
    for (int command = 0; command < 50; command++) begin
      pending_cmd = random_command();
      pending = 1'b1;
      run(3);
      check(!pending && commands.size() == 0, "command not answered within three cycles");
      run($urandom_range(2, 0));
    end
    for (int command = 0; command < 40; command++) begin
      pending_cmd = random_command();
      pending = 1'b1;
      step();
      check(!pending, "command refused after the sweep");
    end
    run(5);
    check(commands.size() == 0, "command left unanswered");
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
    run(10);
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
    init_ready  = 1'b1;
    maint_valid = 1'b0;
    maint_cmd   = '0;
    pending_cmd = '0;
    case_sweep_and_queue();
    case_after_sweep();
    case_reset_in_sweep();
    `KLS_UNIT_VERDICT("tb_delete")
  end

endmodule
