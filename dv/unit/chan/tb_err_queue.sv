// Error report queue testbench
`include "kls_unit.svh"

module tb_err_queue;

  localparam int unsigned Sources = kls_pkg::ErrSources;
  localparam int unsigned Depth = 8;
  localparam int unsigned DropWidth = $clog2(Sources + 1);
  localparam int unsigned RandomCycles = 20_000;
  localparam longint unsigned WatchdogCycles = 100_000;

  // Report with its source and a sequence number of that source
  typedef struct packed {
    kls_pkg::err_e code;
    logic [9:0]    set;
    logic [3:0]    way;
  } report_t;

  // Clock, reset and cycle count
  `KLS_UNIT_CLOCK("tb_err_queue", 5, WatchdogCycles)

  // Device under test
  logic    [  Sources-1:0] report_valid;
  report_t [  Sources-1:0] reports;
  logic                    valid;
  report_t                 report;
  logic    [DropWidth-1:0] dropped;

  kls_err_queue #(
      .report_t(report_t),
      .Sources (Sources),
      .Depth   (Depth)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .report_valid_i(report_valid),
      .report_i      (reports),
      .valid_o       (valid),
      .report_o      (report),
      .dropped_o     (dropped)
  );

  // Check bookkeeping
  `KLS_UNIT_CASES("tb_err_queue", 30, cycle)

  // Reference model: a queue of at most Depth reports that sends its oldest in every cycle
  report_t         model_queue           [      $];
  bit              model_held_valid      [Sources];
  report_t         model_held            [Sources];
  int unsigned     model_first = 0;
  int unsigned     model_dropped = 0;

  // Totals and what the run reached
  longint unsigned total_in = 0;
  longint unsigned total_out = 0;
  longint unsigned total_dropped = 0;
  longint unsigned total_reset = 0;
  int unsigned     full_cycles = 0;
  int unsigned     all_source_cycles = 0;
  int unsigned     drop_cycles = 0;
  int unsigned     sequence_next         [Sources];
  int unsigned     sequence_sent         [Sources] [$];
  longint unsigned sent_by_source        [Sources];

  // Compare the outputs with the model, then advance the model by one clock edge
  always @(posedge clk) begin
    if (rst_n) begin
      check(valid == (model_queue.size() != 0), $sformatf(
            "valid %b with %0d reports in the model", valid, model_queue.size()));
      if (valid && model_queue.size() != 0) begin
        check(report == model_queue[0], $sformatf(
              "report %h, the model sends %h", report, model_queue[0]));
        check_sequence(report);
        total_out++;
      end
      check(32'(dropped) == model_dropped, $sformatf(
            "%0d reports counted as dropped, the model dropped %0d", dropped, model_dropped));
      full_cycles += int'(model_queue.size() == Depth);

      // Send the oldest, then take the held reports
      if (model_queue.size() != 0) begin
        void'(model_queue.pop_front());
      end
      take_held();

      // Hold the reports of this cycle
      for (int source = 0; source < Sources; source++) begin
        model_held_valid[source] = report_valid[source];
        model_held[source] = reports[source];
        total_in += longint'(report_valid[source]);
      end
      all_source_cycles += int'(report_valid == '1);
    end
  end

  // Give the free slots to the held reports, walking the sources from the first of the rotation
  // The chosen reports enter the queue in source order, and the rotation moves past the last
  // source served when some were dropped.
  function automatic void take_held();
    bit          chosen[Sources];
    int unsigned room;
    int unsigned held;
    int unsigned taken;
    int unsigned last;
    room  = Depth - model_queue.size();
    held  = 0;
    taken = 0;
    last  = model_first;
    for (int step_index = 0; step_index < Sources; step_index++) begin
      int unsigned source;
      source = (model_first + step_index) % Sources;
      chosen[source] = 1'b0;
      if (model_held_valid[source]) begin
        held++;
        if (taken < room) begin
          chosen[source] = 1'b1;
          taken++;
          last = source;
        end
      end
    end
    for (int source = 0; source < Sources; source++) begin
      if (chosen[source]) begin
        model_queue.push_back(model_held[source]);
      end
      model_held_valid[source] = 1'b0;
    end
    model_dropped = held - taken;
    if (model_dropped != 0) begin
      model_first = (last + 1) % Sources;
    end
    total_dropped += model_dropped;
    drop_cycles += int'(model_dropped != 0);
  endfunction

  // Keep the order of every source, also across drops
  // The reports of a source that were sent before this one and are still listed were dropped.
  function automatic void check_sequence(report_t value);
    int source;
    bit found;
    source = int'(value.way);
    check(source < Sources, $sformatf("report names source %0d", source));
    if (source < Sources) begin
      found = 1'b0;
      while (!found && sequence_sent[source].size() != 0) begin
        found = (10'(sequence_sent[source].pop_front()) == value.set);
      end
      check(found, $sformatf("source %0d sends report %0d out of order", source, value.set));
      sent_by_source[source]++;
    end
  endfunction

  // Drive the reports of the next cycle
  task automatic drive(logic [Sources-1:0] mask);
    @(negedge clk);
    report_valid = mask;
    for (int source = 0; source < Sources; source++) begin
      reports[source] = '0;
      if (mask[source]) begin
        reports[source].code = kls_pkg::err_e'(4'($urandom_range(14, 1)));
        reports[source].set  = 10'(sequence_next[source]);
        reports[source].way  = 4'(source);
        sequence_sent[source].push_back(sequence_next[source]);
        sequence_next[source]++;
      end else begin
        reports[source] = report_t'($bits(report_t)'($urandom));
      end
    end
  endtask

  task automatic idle(int unsigned cycles);
    drive('0);
    repeat (cycles) drive('0);
  endtask

  // Reset the queue and the model
  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    report_valid = '0;
    total_reset += longint'(model_queue.size());
    for (int source = 0; source < Sources; source++) begin
      total_reset += longint'(model_held_valid[source]);
      model_held_valid[source] = 1'b0;
    end
    model_queue.delete();
    model_first   = 0;
    model_dropped = 0;
    for (int source = 0; source < Sources; source++) begin
      sequence_sent[source].delete();
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // One source at a time
  task automatic case_single();
    begin_case("single reports");
    reset_dut();
    for (int source = 0; source < Sources; source++) begin
      drive(Sources'(1) << source);
      idle(3);
    end
    end_case();
  endtask

  // Every source in one cycle, into an empty queue
  // An empty queue takes Depth reports of one cycle and drops those of the last sources.
  task automatic case_simultaneous();
    longint unsigned dropped_before;
    longint unsigned expected;
    begin_case("simultaneous reports from every source");
    reset_dut();
    expected = (Sources > Depth) ? longint'(Sources - Depth) : 0;
    for (int round = 0; round < 5; round++) begin
      dropped_before = total_dropped;
      drive('1);
      idle(Sources + 3);
      check(total_dropped - dropped_before == expected, $sformatf(
            "an empty queue dropped %0d of %0d reports, expected %0d",
            total_dropped - dropped_before,
            Sources,
            expected
            ));
    end
    end_case();
  endtask

  // Check the drops of a run that ends with a full queue
  // The queue takes Depth reports and one more for every report it sent meanwhile.
  task automatic check_filled(int unsigned cycles, longint unsigned in_before,
                              longint unsigned dropped_before);
    longint unsigned offered;
    offered = total_in - in_before;
    check(total_dropped - dropped_before == offered - (cycles + Depth - 1), $sformatf(
          "%0d of %0d reports dropped, expected all but %0d",
          total_dropped - dropped_before,
          offered,
          cycles + Depth - 1
          ));
  endtask

  // One source in every cycle drains without a drop, two fill the queue
  task automatic case_back_to_back();
    longint unsigned dropped_before;
    longint unsigned in_before;
    begin_case("back-to-back reports");
    reset_dut();
    dropped_before = total_dropped;
    for (int source = 0; source < Sources; source++) begin
      repeat (40) drive(Sources'(1) << source);
    end
    idle(3);
    check(total_dropped == dropped_before, "reports of one source in every cycle dropped");
    dropped_before = total_dropped;
    in_before = total_in;
    repeat (40) drive(Sources'(3));
    idle(Depth + 3);
    check_filled(40, in_before, dropped_before);
    end_case();
  endtask

  // Every source in every cycle fills the queue and drops the rest
  task automatic case_full();
    longint unsigned dropped_before;
    longint unsigned in_before;
    begin_case("full queue");
    reset_dut();
    dropped_before = total_dropped;
    in_before = total_in;
    repeat (30) drive('1);
    idle(Depth + 3);
    check_filled(30, in_before, dropped_before);
    end_case();
  endtask

  // Every source in every cycle reaches the log in turn
  // From reset, the sources are served one after another, so their counts differ by at most one.
  task automatic case_flood();
    longint unsigned sent_before[Sources];
    longint unsigned fewest;
    longint unsigned most;
    begin_case("flood from every source");
    reset_dut();
    foreach (sent_before[source]) sent_before[source] = sent_by_source[source];
    repeat (25 * Sources) drive('1);
    idle(Depth + 3);
    fewest = '1;
    most   = 0;
    for (int source = 0; source < Sources; source++) begin
      longint unsigned sent;
      sent = sent_by_source[source] - sent_before[source];
      $display("tb_err_queue: flood, source %0d sent %0d reports", source, sent);
      fewest = (sent < fewest) ? sent : fewest;
      most   = (sent > most) ? sent : most;
    end
    check(fewest >= 25 && most - fewest <= 1, $sformatf(
          "a flood of %0d cycles gave between %0d and %0d reports per source",
          25 * Sources,
          fewest,
          most
          ));
    end_case();
  endtask

  // Random load, with a reset in the middle
  task automatic case_random();
    int unsigned density;
    logic [Sources-1:0] mask;
    begin_case("random reports");
    reset_dut();
    for (int step_index = 0; step_index < RandomCycles; step_index++) begin
      // Give some stretches every source, which grows rarer as sources are added
      if (step_index % 500 == 0) begin
        case ($urandom_range(
            7
        ))
          0: density = 16;
          1, 2: density = $urandom_range(16);
          default: density = $urandom_range(3);
        endcase
      end
      for (int source = 0; source < Sources; source++) begin
        mask[source] = ($urandom_range(15) < density);
      end
      drive(mask);
      if (step_index == RandomCycles / 2) begin
        reset_dut();
      end
    end
    idle(Depth + 3);
    end_case();
  endtask

  // Run every case
  initial begin
    report_valid = '0;
    reports = '0;
    for (int source = 0; source < Sources; source++) begin
      sequence_next[source] = 0;
      sequence_sent[source].delete();
      sent_by_source[source]   = 0;
      model_held_valid[source] = 1'b0;
    end
    case_single();
    case_simultaneous();
    case_back_to_back();
    case_full();
    case_flood();
    case_random();

    // Every report is sent or dropped, and the run reached what it aims at
    begin_case("totals");
    idle(Depth + 3);
    $display("tb_err_queue: %0d reports in, %0d sent, %0d dropped, %0d cleared by a reset",
             total_in, total_out, total_dropped, total_reset);
    $display("tb_err_queue: %0d cycles with every source, %0d full, %0d with drops",
             all_source_cycles, full_cycles, drop_cycles);
    check(total_in == total_out + total_dropped + total_reset,
          "reports neither sent, dropped nor cleared by a reset");
    check(all_source_cycles > 100 && full_cycles > 100 && drop_cycles > 100,
          "the run did not load the queue enough");
    end_case();

    `KLS_UNIT_VERDICT("tb_err_queue")
  end

endmodule
