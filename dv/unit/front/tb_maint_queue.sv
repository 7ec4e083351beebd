// Maintenance sequencer request sources testbench
`include "kls_unit.svh"
`include "kls_types.svh"
`include "kls_core_types.svh"

module tb_maint_queue;

  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall;
  `KLS_SLICE_TYPES(Cfg)
  `KLS_CORE_TYPES(Cfg)

  localparam int unsigned Ways = Cfg.ways;
  localparam int unsigned MaintTracker = Cfg.trackers - 1;
  localparam int unsigned PassToResult = 4;
  localparam int unsigned BusyCycles = 300;
  localparam int unsigned SettleCycles = 100;
  localparam longint unsigned WatchdogCycles = 40_000;

  typedef struct packed {
    set_t set;
    way_t way;
    logic isolated;
  } entry_ref_t;

  // Clock, reset and cycle count
  `KLS_UNIT_CLOCK("tb_maint_queue", 5, WatchdogCycles)

  // Device under test
  logic                       cmd_valid;
  kls_pkg::maint_cmd_t        cmd;
  logic                       cmd_ready;
  logic                       done_valid;
  logic                [63:0] done_data;
  logic                       suspect_valid;
  set_t                       suspect_set_in;
  way_t                       suspect_way_in;
  logic                       suspect_ready;
  logic                       pending_valid;
  trk_t                       pending_trk;
  set_t                       pending_set;
  way_t                       pending_way;
  logic                       pending_take;
  logic                       keep_valid;
  trk_t                       keep_trk;
  logic                       suspect_done;
  set_t                       suspect_set;
  way_t                       suspect_way;
  set_t                       holder_set;
  way_t                       holder_way;
  logic                       evict_valid;
  set_t                       evict_set;
  way_mask_t                  evict_ways;
  logic                       pass_valid;
  issue_t                     pass;
  logic                       pass_ready;
  logic                       result_valid;
  tag_entry_t                 result_entry;
  logic                       result_fatal;
  way_mask_t                  result_map;
  logic                       result_map_fatal;
  logic                       result_held;
  logic                       result_deleted;
  logic                       admit_valid;
  line_addr_t                 admit_addr;
  way_t                       admit_way;
  part_t                      admit_part;
  logic                       admit_evict;
  logic                       admit_ready;
  logic                       flushed;
  logic                       retired;
  logic                       busy;

  kls_maint #(
      .Cfg         (Cfg),
      .issue_port_t(issue_t),
      .entry_t     (tag_entry_t)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cmd_valid_i       (cmd_valid),
      .cmd_i             (cmd),
      .cmd_ready_o       (cmd_ready),
      .done_valid_o      (done_valid),
      .done_data_o       (done_data),
      .suspect_valid_i   (suspect_valid),
      .suspect_set_i     (suspect_set_in),
      .suspect_way_i     (suspect_way_in),
      .suspect_ready_o   (suspect_ready),
      .pending_valid_i   (pending_valid),
      .pending_trk_i     (pending_trk),
      .pending_set_i     (pending_set),
      .pending_way_i     (pending_way),
      .pending_take_o    (pending_take),
      .keep_valid_o      (keep_valid),
      .keep_trk_o        (keep_trk),
      .suspect_done_o    (suspect_done),
      .suspect_set_o     (suspect_set),
      .suspect_way_o     (suspect_way),
      .evict_valid_i     (evict_valid),
      .evict_set_i       (evict_set),
      .evict_ways_i      (evict_ways),
      .pass_valid_o      (pass_valid),
      .pass_o            (pass),
      .pass_ready_i      (pass_ready),
      .result_valid_i    (result_valid),
      .result_entry_i    (result_entry),
      .result_fatal_i    (result_fatal),
      .result_map_i      (result_map),
      .result_map_fatal_i(result_map_fatal),
      .result_held_i     (result_held),
      .result_deleted_i  (result_deleted),
      .result_retry_i    (1'b0),
      .holder_set_o      (holder_set),
      .holder_way_o      (holder_way),
      .holder_valid_i    (1'b0),
      .holder_addr_i     ('0),
      .holder_part_i     ('0),
      .admit_valid_o     (admit_valid),
      .admit_addr_o      (admit_addr),
      .admit_way_o       (admit_way),
      .admit_part_o      (admit_part),
      .admit_evict_o     (admit_evict),
      .admit_ready_i     (admit_ready),
      .flushed_i         (flushed),
      .retired_i         (retired),
      .busy_o            (busy)
  );

  // Check bookkeeping
  `KLS_UNIT_CASES("tb_maint_queue", 20, cycle)

  // Record every map pass
  // A pass is answered as a way that is already deleted, which ends an internal deletion at its
  // map pass, so each request shows as exactly one pass. A pass of a register command is instead
  // answered as a valid line, so its deletion stays on the maintenance tracker until released.
  entry_ref_t      passes              [$];
  longint unsigned result_due          [$];
  bit              command_passes      [$];
  bit              hold_command = 1'b0;

  // A map pass carries the set, the way, the command, the isolated flag and the mark of a first
  // pass, and every other field is zero. Each request here ends at its first pass.
  function automatic issue_t map_pass(issue_t seen);
    issue_t expected;
    expected = '0;
    expected.tracker = trk_t'(MaintTracker);
    expected.pass = kls_pkg::PassMaint;
    expected.op = kls_pkg::ReqDelete;
    expected.addr = line_addr_t'(set_t'(seen.addr));
    expected.way = seen.way;
    expected.maint_op = kls_pkg::MaintDelete;
    expected.isolated = seen.isolated;
    expected.first = 1'b1;
    return expected;
  endfunction

  always @(posedge clk) begin
    if (rst_n && pass_valid && pass_ready) begin
      passes.push_back('{set: set_t'(pass.addr), way: pass.way, isolated: pass.isolated});
      result_due.push_back(cycle + PassToResult);
      command_passes.push_back(hold_command && set_t'(pass.addr) == set_t'(cmd.set));
      check(pass == map_pass(pass), $sformatf("map pass %p, expected %p", pass, map_pass(pass)));
    end
  end

  always @(negedge clk) begin
    result_valid   = 1'b0;
    result_deleted = 1'b1;
    result_entry   = '0;
    if (result_due.size() != 0 && cycle >= result_due[0]) begin
      void'(result_due.pop_front());
      result_valid = 1'b1;
      if (command_passes.pop_front()) begin
        result_deleted = 1'b0;
        result_entry.valid = 1'b1;
      end
    end
  end

  // Keep the maintenance tracker busy until released
  bit release_tracker = 1'b0;

  initial begin
    admit_ready = 1'b0;
    retired = 1'b0;
    forever begin
      @(negedge clk);
      admit_ready = admit_valid;
      retired = 1'b0;
      if (admit_ready) begin
        wait (release_tracker);
        @(negedge clk);
        admit_ready = 1'b0;
        flushed = 1'b1;
        @(negedge clk);
        flushed = 1'b0;
        retired = 1'b1;
      end
    end
  end

  // Offer the suspect table's requests, each held until taken
  entry_ref_t suspect_queue[$];
  int unsigned suspect_taken = 0;

  always @(negedge clk) begin
    suspect_valid = suspect_queue.size() != 0;
    if (suspect_valid) begin
      suspect_set_in = suspect_queue[0].set;
      suspect_way_in = suspect_queue[0].way;
    end
  end

  always @(posedge clk) begin
    if (rst_n && suspect_valid && suspect_ready) begin
      check(!busy, "suspect deletion taken while the sequencer is busy");
      void'(suspect_queue.pop_front());
      suspect_taken++;
    end
  end

  // Offer the lowest retired holder of an isolated entry, as the trackers do
  entry_ref_t  pending_list      [$];
  trk_t        pending_owner     [$];
  int unsigned pending_taken = 0;

  always @(negedge clk) begin
    pending_valid = pending_list.size() != 0;
    if (pending_valid) begin
      pending_set = pending_list[0].set;
      pending_way = pending_list[0].way;
      pending_trk = pending_owner[0];
    end
  end

  always @(posedge clk) begin
    if (rst_n && pending_take) begin
      check(pending_valid && !busy,
            "isolated entry's deletion taken while none is offered or busy");
      void'(pending_list.pop_front());
      void'(pending_owner.pop_front());
      pending_taken++;
    end
  end

  // No internal deletion is answered on the register response
  int unsigned answers = 0;

  always @(posedge clk) begin
    if (rst_n && done_valid) begin
      answers++;
    end
  end

  // Let every held deletion run and compare the map passes with the expected ones
  task automatic drain_and_compare(entry_ref_t expected[$]);
    pass_ready = 1'b1;
    repeat (SettleCycles) @(negedge clk);
    check(!busy, "sequencer still busy after the requests drained");
    check(passes.size() == expected.size(), $sformatf(
          "%0d map passes, expected %0d", passes.size(), expected.size()));
    foreach (expected[index]) begin
      if (index < passes.size()) begin
        check(passes[index] == expected[index], $sformatf(
              "pass %0d for set %0d way %0d isolated %b, expected set %0d way %0d isolated %b",
              index,
              passes[index].set,
              passes[index].way,
              passes[index].isolated,
              expected[index].set,
              expected[index].way,
              expected[index].isolated
              ));
      end
    end
    passes.delete();
  endtask

  // Start a register deletion whose line stays on the maintenance tracker
  task automatic start_busy_command(kls_pkg::maint_cmd_t command);
    release_tracker = 1'b0;
    hold_command = 1'b1;
    pass_ready = 1'b1;
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd = command;
    #1;
    while (!cmd_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    cmd_valid = 1'b0;
    while (!admit_ready) @(negedge clk);
  endtask

  task automatic release_command();
    int unsigned waited;
    release_tracker = 1'b1;
    waited = 0;
    while (answers == 0 && waited < 50) begin
      @(negedge clk);
      waited++;
    end
    check(answers == 1, $sformatf("%0d answers to the register deletion", answers));
    answers = 0;
    hold_command = 1'b0;
    release_tracker = 1'b0;
    void'(passes.pop_front());
  endtask

  entry_ref_t first;
  entry_ref_t second;
  entry_ref_t third;
  entry_ref_t fourth;
  entry_ref_t fifth;

  initial begin
    cmd_valid = 1'b0;
    cmd = '0;
    suspect_valid = 1'b0;
    suspect_set_in = '0;
    suspect_way_in = '0;
    pending_valid = 1'b0;
    pending_trk = '0;
    pending_set = '0;
    pending_way = '0;
    evict_valid = 1'b0;
    evict_set = '0;
    evict_ways = '0;
    pass_ready = 1'b0;
    result_valid = 1'b0;
    result_entry = '0;
    result_fatal = 1'b0;
    result_map = '0;
    result_map_fatal = 1'b0;
    result_held = 1'b0;
    result_deleted = 1'b1;
    flushed = 1'b0;
    first = '{set: set_t'(37), way: way_t'(2), isolated: 1'b0};
    second = '{set: set_t'(200), way: way_t'(Ways - 1), isolated: 1'b0};
    third = '{set: set_t'(5), way: way_t'(0), isolated: 1'b1};
    fourth = '{set: set_t'(704), way: way_t'(1), isolated: 1'b1};
    fifth = '{set: set_t'(1023), way: way_t'(3), isolated: 1'b0};
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // One suspect request while the map pass is held
    begin_case("suspect_request_held");
    suspect_queue.push_back(first);
    repeat (20) @(negedge clk);
    check(suspect_queue.size() == 0, "suspect request not taken by an idle sequencer");
    drain_and_compare('{first});
    end_case();

    // Requests of both sources wait while a register deletion keeps the sequencer busy, and
    // then run once each, the isolated entries first
    begin_case("requests_behind_busy_deletion");
    start_busy_command('{op: kls_pkg::MaintDelete, set: 10'(900), way: 4'(1)});
    suspect_queue.push_back(first);
    suspect_queue.push_back(second);
    pending_list.push_back(third);
    pending_owner.push_back(trk_t'(3));
    pending_list.push_back(fourth);
    pending_owner.push_back(trk_t'(17));
    repeat (BusyCycles) @(negedge clk);
    check(suspect_queue.size() == 2 && pending_list.size() == 2,
          "a request was taken while the sequencer was busy");
    release_command();
    drain_and_compare('{third, fourth, first, second});
    end_case();

    // A request for the same entry again after its deletion runs again
    begin_case("request_after_deletion");
    suspect_queue.push_back(fifth);
    drain_and_compare('{fifth});
    suspect_queue.push_back(fifth);
    drain_and_compare('{fifth});
    end_case();

    // A held entry isolated while the suspect table waits goes first
    begin_case("isolated_entry_overtakes_suspect");
    pass_ready = 1'b0;
    suspect_queue.push_back(first);
    repeat (5) @(negedge clk);
    pending_list.push_back(third);
    pending_owner.push_back(trk_t'(9));
    suspect_queue.push_back(second);
    drain_and_compare('{first, third, second});
    check(suspect_taken == 7 && pending_taken == 3, $sformatf(
          "%0d suspect and %0d isolated deletions taken, 7 and 3 expected",
          suspect_taken,
          pending_taken
          ));
    end_case();

    `KLS_UNIT_VERDICT("tb_maint_queue")
  end

endmodule
