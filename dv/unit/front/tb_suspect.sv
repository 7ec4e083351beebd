// Suspect table testbench
`include "kls_unit.svh"
`include "kls_types.svh"

module tb_suspect;

  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall;
  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Entries = Cfg.suspect_entries;
  localparam int unsigned Ports = 3;
  localparam int unsigned OverflowMax = 65_535;
  localparam longint Tick = 64'd1 << 16;
  localparam longint Window = 64'd1 << 20;
  localparam longint unsigned WatchdogCycles = 15_000_000;
  localparam longint Period = 100;

  // Clock, reset and cycle count
  `KLS_UNIT_CLOCK("tb_suspect", Period / 2, WatchdogCycles)

  // Device under test
  logic [Ports-1:0] err_valid;
  set_t [Ports-1:0] err_set;
  way_t [Ports-1:0] err_way;
  logic             del_valid;
  set_t             del_set;
  way_t             del_way;
  logic             del_ready;
  logic             overflow;
  set_t             overflow_set;
  way_t             overflow_way;
  logic [     15:0] overflow_count;
  logic [      3:0] read_index;
  logic             read_valid;
  set_t             read_set;
  way_t             read_way;
  logic [      1:0] read_count;
  logic             read_requested;
  logic [      4:0] read_stamp;

  kls_suspect #(
      .Cfg  (Cfg),
      .Ports(Ports)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .err_valid_i     (err_valid),
      .err_set_i       (err_set),
      .err_way_i       (err_way),
      .del_valid_o     (del_valid),
      .del_set_o       (del_set),
      .del_way_o       (del_way),
      .del_ready_i     (del_ready),
      .overflow_o      (overflow),
      .overflow_set_o  (overflow_set),
      .overflow_way_o  (overflow_way),
      .overflow_count_o(overflow_count),
      .read_index_i    (read_index),
      .read_valid_o    (read_valid),
      .read_set_o      (read_set),
      .read_way_o      (read_way),
      .read_count_o    (read_count),
      .read_requested_o(read_requested),
      .read_stamp_o    (read_stamp)
  );

  // Cycles since reset, the time base of the table
  longint now_cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_cycle <= 0;
    end else begin
      now_cycle <= now_cycle + 1;
    end
  end

  // Check bookkeeping
  `KLS_UNIT_CASES("tb_suspect", 20, now_cycle)

  // Reference model
  // Suspects are kept with the absolute cycle of their first error. A suspect is live while at
  // most 16 boundaries of 2^16-cycle ticks have passed since that error, or while its deletion
  // waits. A new suspect takes the lowest index that holds no live one.
  typedef struct {
    bit     valid;
    int     set;
    int     way;
    int     count;
    longint first;
    bit     requested;
  } suspect_t;

  suspect_t    model                [Entries];
  bit          offer_held;
  int          offer_index;
  int unsigned model_overflow;
  bit          model_pulse;
  int          model_drop_set;
  int          model_drop_way;
  int unsigned multi_drops;
  int unsigned same_cycle_deletions;
  int unsigned deletions;
  int unsigned reuses;

  function automatic bit live(int index, longint at);
    return model[index].valid && (model[index].requested ||
                                  (at / Tick) - (model[index].first / Tick) <= 16);
  endfunction

  function automatic int offered();
    if (offer_held) begin
      return offer_index;
    end
    for (int index = 0; index < Entries; index++) begin
      if (live(index, now_cycle) && model[index].requested) begin
        return index;
      end
    end
    return -1;
  endfunction

  function automatic int find(int set, int way, longint at);
    for (int index = 0; index < Entries; index++) begin
      if (live(index, at) && model[index].set == set && model[index].way == way) begin
        return index;
      end
    end
    return -1;
  endfunction

  // Apply one cycle of input to the model, at the cycle the table samples it
  // The ports are taken one after another, each seeing what the ports before it did.
  function automatic void model_cycle(bit valid[Ports], int set[Ports], int way[Ports], bit ready,
                                      longint at);
    int offer;
    int hit;
    int slot;
    int drops;
    offer = offered();
    model_pulse = 1'b0;
    drops = 0;
    for (int port = 0; port < Ports; port++) begin
      hit = find(set[port], way[port], at);
      if (valid[port] && hit >= 0) begin
        if (!model[hit].requested) begin
          model[hit].count++;
          model[hit].requested = (model[hit].count == 3);
        end
      end else if (valid[port]) begin
        slot = -1;
        for (int index = Entries - 1; index >= 0; index--) begin
          if (!live(index, at)) begin
            slot = index;
          end
        end
        if (slot >= 0) begin
          reuses += int'(model[slot].valid);
          model[slot] = '{
              valid: 1'b1,
              set: set[port],
              way: way[port],
              count: 1,
              first: at,
              requested: 1'b0
          };
        end else begin
          if (!model_pulse) begin
            model_drop_set = set[port];
            model_drop_way = way[port];
          end
          model_pulse = 1'b1;
          drops++;
          if (model_overflow < OverflowMax) begin
            model_overflow++;
          end
        end
      end
    end
    multi_drops += int'(drops > 1);
    if (offer >= 0 && ready) begin
      model[offer].valid = 1'b0;
      model[offer].requested = 1'b0;
      deletions++;
    end
    offer_held = (offer >= 0) && !ready;
    if (offer >= 0) begin
      offer_index = offer;
    end
  endfunction

  // Compare the outputs and, when asked, every entry on the read port
  task automatic compare(bit whole_table);
    int offer;
    offer = offered();
    check(del_valid == (offer >= 0), $sformatf(
          "deletion valid %0b, expected %0b", del_valid, offer >= 0));
    if (offer >= 0 && del_valid) begin
      check(del_set == set_t'(model[offer].set) && del_way == way_t'(model[offer].way), $sformatf(
            "deletion of set %0d way %0d, expected set %0d way %0d",
            del_set,
            del_way,
            model[offer].set,
            model[offer].way
            ));
    end
    check(overflow == model_pulse, $sformatf(
          "overflow pulse %0b, expected %0b", overflow, model_pulse));
    if (overflow && model_pulse) begin
      check(overflow_set == set_t'(model_drop_set) && overflow_way == way_t'(model_drop_way),
            $sformatf(
            "dropped error named as set %0d way %0d, expected set %0d way %0d",
            overflow_set,
            overflow_way,
            model_drop_set,
            model_drop_way
            ));
    end
    check(overflow_count == 16'(model_overflow), $sformatf(
          "overflow count %0d, expected %0d", overflow_count, model_overflow));
    if (whole_table) begin
      for (int index = 0; index < Entries; index++) begin
        bit expect_valid;
        read_index = 4'(index);
        #1;
        expect_valid = now_cycle > 0 && live(index, now_cycle - 1);
        check(read_valid == expect_valid, $sformatf(
              "entry %0d valid %0b, expected %0b", index, read_valid, expect_valid));
        if (expect_valid && read_valid) begin
          check(
              read_set == set_t'(model[index].set) && read_way == way_t'(model[index].way) &&
                    read_count == 2'(model[index].count) &&
                    read_requested == model[index].requested &&
                    read_stamp == 5'(model[index].first / Tick),
              $sformatf(
              "entry %0d holds set %0d way %0d count %0d requested %0b stamp %0d",
              index,
              read_set,
              read_way,
              read_count,
              read_requested,
              read_stamp
              ));
        end
      end
    end
  endtask

  // Drive one cycle and follow it in the model
  // The cases hand each cycle to one driver process. Verilator copies a task body into every
  // call, and the checks in every step made its build take minutes.
  typedef struct {
    bit valid[Ports];
    int set[Ports];
    int way[Ports];
    bit ready;
    bit whole_table;
  } stimulus_t;

  stimulus_t next_cycle;
  bit        cycle_pending = 1'b0;
  event      cycle_done;

  task automatic step(bit valid, int set, int way, bit ready, bit whole_table = 1'b0);
    for (int port = 0; port < Ports; port++) begin
      next_cycle.valid[port] = (port == 0) && valid;
      next_cycle.set[port]   = set;
      next_cycle.way[port]   = way;
    end
    next_cycle.ready = ready;
    next_cycle.whole_table = whole_table;
    cycle_pending = 1'b1;
    @(cycle_done);
  endtask

  // Drive every port in one cycle
  task automatic step_ports(bit valid[Ports], int set[Ports], int way[Ports], bit ready,
                            bit whole_table = 1'b0);
    next_cycle.valid = valid;
    next_cycle.set = set;
    next_cycle.way = way;
    next_cycle.ready = ready;
    next_cycle.whole_table = whole_table;
    cycle_pending = 1'b1;
    @(cycle_done);
  endtask

  always @(negedge clk) begin
    if (cycle_pending) begin
      for (int port = 0; port < Ports; port++) begin
        err_valid[port] = next_cycle.valid[port];
        err_set[port]   = set_t'(next_cycle.set[port]);
        err_way[port]   = way_t'(next_cycle.way[port]);
      end
      del_ready = next_cycle.ready;
      #1;
      compare(next_cycle.whole_table);
      model_cycle(next_cycle.valid, next_cycle.set, next_cycle.way, next_cycle.ready, now_cycle);
      cycle_pending = 1'b0;
      ->cycle_done;
    end
  end

  // Let cycles pass with no error and no deletion taken
  // Wait out the cycles after the first with one delay, which the simulators run much faster
  // than one wait per clock edge.
  task automatic idle(longint cycles);
    if (cycles > 0) begin
      step(1'b0, 0, 0, 1'b0);
      #((cycles - 1) * Period);
    end
  endtask

  // Idle until the next step is sampled in the given cycle
  task automatic advance_to(longint at);
    check(at > now_cycle, $sformatf("cycle %0d is already past", at));
    idle(at - now_cycle - 1);
  endtask

  task automatic error_at(longint at, int set, int way);
    advance_to(at);
    step(1'b1, set, way, 1'b0, 1'b1);
    check(now_cycle == at, "error not sampled in its cycle");
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n     = 1'b0;
    err_valid = '0;
    del_ready = 1'b0;
    repeat (2) @(negedge clk);
    #1;
    check(!del_valid && !overflow && overflow_count == '0, "outputs active in reset");
    for (int index = 0; index < Entries; index++) begin
      model[index] = '{valid: 1'b0, set: 0, way: 0, count: 0, first: 0, requested: 1'b0};
    end
    offer_held = 1'b0;
    offer_index = 0;
    model_overflow = 0;
    model_pulse = 1'b0;
    model_drop_set = 0;
    model_drop_way = 0;
    deletions = 0;
    reuses = 0;
    rst_n = 1'b1;
  endtask

  // First cycle of the tick after the next one, plus a phase
  function automatic longint tick_start(longint phase);
    return ((now_cycle / Tick) + 2) * Tick + phase;
  endfunction

  // Take the pending deletion and check that it names the line
  task automatic expect_deletion(int set, int way);
    step(1'b0, 0, 0, 1'b0);
    check(del_valid && del_set == set_t'(set) && del_way == way_t'(way), $sformatf(
          "no deletion request for set %0d way %0d", set, way));
    step(1'b0, 0, 0, 1'b1);
    step(1'b0, 0, 0, 1'b0, 1'b1);
    check(!del_valid, "deletion request stayed after it was taken");
    check(find(set, way, now_cycle) < 0, "entry not freed after its deletion");
  endtask

  // Three errors within the window request a deletion
  task automatic case_three_in_window();
    longint first;
    begin_case("three errors within the window");
    reset_dut();
    first = tick_start(1234);
    error_at(first, 5, 3);
    error_at(first + 1000, 5, 3);
    step(1'b0, 0, 0, 1'b1, 1'b1);
    check(!del_valid && deletions == 0, "deletion requested after two errors");
    error_at(first + Window, 5, 3);
    expect_deletion(5, 3);
    end_case();
  endtask

  // An error after the window starts a new count
  task automatic case_two_then_late();
    longint first;
    begin_case("two errors, then one after the window");
    reset_dut();
    first = tick_start(77);
    error_at(first, 9, 1);
    error_at(first + 10, 9, 1);
    error_at(first + Window + Tick, 9, 1);
    step(1'b0, 0, 0, 1'b1, 1'b1);
    check(!del_valid && deletions == 0, "deletion requested for an error after the window");
    read_index = 4'd0;
    #1;
    check(read_valid && read_count == 2'd1 && read_stamp == 5'((first + Window + Tick) / Tick),
          "late error did not start a new entry with a count of one");
    end_case();
  endtask

  // The window ends between 2^20 and 2^20 + 2^16 - 1 cycles after the first error
  // Lines 1 and 2 start a tick, lines 3 and 4 end one. Each third error falls on the last cycle
  // that counts or on the first that does not.
  task automatic case_window_edges();
    longint start;
    begin_case("window edges");
    reset_dut();
    start = tick_start(0);
    error_at(start, 1, 1);
    error_at(start + 1, 1, 1);
    error_at(start + Tick, 2, 2);
    error_at(start + Tick + 1, 2, 2);
    error_at(start + 3 * Tick - 1, 3, 3);
    error_at(start + 3 * Tick, 3, 3);
    error_at(start + 4 * Tick - 1, 4, 4);
    error_at(start + 4 * Tick, 4, 4);
    error_at(start + Window + Tick - 1, 1, 1);
    expect_deletion(1, 1);
    error_at(start + Tick + Window + Tick, 2, 2);
    step(1'b0, 0, 0, 1'b1, 1'b1);
    check(!del_valid && deletions == 1, "error at 2^20 + 2^16 cycles counted");
    error_at(start + 3 * Tick - 1 + Window, 3, 3);
    expect_deletion(3, 3);
    error_at(start + 4 * Tick - 1 + Window + 1, 4, 4);
    step(1'b0, 0, 0, 1'b1, 1'b1);
    check(!del_valid && deletions == 2, "error at 2^20 + 1 cycles counted after a late start");
    end_case();
  endtask

  // A full table drops new errors and counts them, saturating
  task automatic case_overflow();
    begin_case("overflow");
    reset_dut();
    for (int line = 0; line < Entries; line++) begin
      step(1'b1, 100 + line, line % Cfg.ways, 1'b0);
    end
    for (int line = 0; line < 5; line++) begin
      step(1'b1, 200 + line, 0, 1'b0);
    end
    step(1'b1, 100, 0, 1'b0);
    step(1'b0, 0, 0, 1'b0, 1'b1);
    check(overflow_count == 16'd5, $sformatf("overflow count %0d after 5 drops", overflow_count));
    for (int drop = 0; drop < OverflowMax; drop++) begin
      step(1'b1, 300 + drop % 500, 1, 1'b0);
    end
    step(1'b0, 0, 0, 1'b0, 1'b1);
    check(overflow_count == 16'hffff, "overflow count did not saturate");
    end_case();
  endtask

  // A full table reuses an expired entry
  task automatic case_reuse_expired();
    longint first;
    begin_case("full table with an expired entry");
    reset_dut();
    first = tick_start(500);
    error_at(first, 7, 0);
    error_at(first + 400_000, 8, 0);
    for (int line = 2; line < Entries; line++) begin
      step(1'b1, 10 + line, 2, 1'b0);
    end
    error_at(first + Window + Tick, 20, 5);
    step(1'b0, 0, 0, 1'b0);
    check(model_overflow == 0 && overflow_count == '0, "error dropped beside an expired entry");
    read_index = 4'd0;
    #1;
    check(read_valid && read_set == set_t'(20) && read_way == way_t'(5) && read_count == 2'd1,
          "expired entry 0 not reused");
    step(1'b1, 21, 5, 1'b0);
    step(1'b0, 0, 0, 1'b0, 1'b1);
    check(model_overflow == 1 && overflow_count == 16'd1, "second new error not dropped");
    end_case();
  endtask

  // A waiting request stays offered while a lower entry asks for deletion
  task automatic case_held_request();
    begin_case("held deletion request");
    reset_dut();
    for (int line = 0; line < 2; line++) begin
      step(1'b1, 40 + line, 0, 1'b0);
    end
    repeat (2) step(1'b1, 41, 0, 1'b0);
    step(1'b0, 0, 0, 1'b0);
    check(del_valid && del_set == set_t'(41), "entry 1 did not request deletion");
    repeat (2) step(1'b1, 40, 0, 1'b0);
    repeat (3) step(1'b0, 0, 0, 1'b0, 1'b1);
    check(del_valid && del_set == set_t'(41), "request changed while it waited");
    step(1'b0, 0, 0, 1'b1);
    step(1'b0, 0, 0, 1'b0);
    check(del_valid && del_set == set_t'(40), "second request not offered after the first");
    step(1'b0, 0, 0, 1'b1);
    step(1'b0, 0, 0, 1'b0, 1'b1);
    check(!del_valid, "requests left after both were taken");
    end_case();
  endtask

  // A deletion requested in the last counting cycle of the window outlives the window
  // The request waits for two more windows, as behind a busy maintenance tracker, while the rest
  // of the table fills. The waiting entry is never taken for a new error, which is dropped.
  task automatic case_late_third_waits();
    longint first;
    begin_case("third error at the end of the window while the deletion waits");
    reset_dut();
    first = tick_start(0);
    error_at(first, 60, 6);
    error_at(first + 1, 60, 6);
    error_at(first + Window + Tick - 1, 60, 6);
    step(1'b0, 0, 0, 1'b0, 1'b1);
    check(del_valid && del_set == set_t'(60) && del_way == way_t'(6),
          "no deletion request after a third error in the last cycle of the window");
    idle(2 * Window);
    step(1'b0, 0, 0, 1'b0, 1'b1);
    check(del_valid && del_set == set_t'(60) && del_way == way_t'(6),
          "waiting deletion request lost after its window");
    for (int line = 1; line < Entries; line++) begin
      step(1'b1, 70 + line, 1, 1'b0);
    end
    step(1'b1, 90, 2, 1'b0);
    step(1'b0, 0, 0, 1'b0, 1'b1);
    check(model_overflow == 1 && overflow_count == 16'd1,
          "new error not dropped beside an entry that waits for its deletion");
    expect_deletion(60, 6);
    end_case();
  endtask

  // Errors of one cycle on one way add up, and the drops of one cycle are all counted
  task automatic case_same_cycle();
    bit valid[Ports];
    int set  [Ports];
    int way  [Ports];
    begin_case("errors of one cycle");
    reset_dut();
    valid = '{default: 1'b1};
    set   = '{default: 60};
    way   = '{default: 2};
    step_ports(valid, set, way, 1'b0, 1'b1);
    expect_deletion(60, 2);
    same_cycle_deletions++;
    set = '{61, 62, 61};
    way = '{1, 1, 1};
    step_ports(valid, set, way, 1'b0, 1'b1);
    step(1'b1, 61, 1, 1'b0, 1'b1);
    expect_deletion(61, 1);
    same_cycle_deletions++;
    for (int line = 1; line < Entries; line++) begin
      step(1'b1, 100 + line, line % Cfg.ways, 1'b0);
    end
    set = '{300, 62, 301};
    way = '{0, 1, 4};
    step_ports(valid, set, way, 1'b0, 1'b1);
    step(1'b0, 0, 0, 1'b0, 1'b1);
    check(overflow_count == 16'd2, $sformatf(
          "overflow count %0d after two drops in one cycle", overflow_count));
    end_case();
  endtask

  // Random errors over small and large sets of lines, with long gaps and random backpressure
  task automatic case_random();
    int lines;
    bit valid;
    bit ready;
    begin_case("random traffic");
    reset_dut();
    for (int burst = 0; burst < 40; burst++) begin
      lines = (burst % 3 == 0) ? 24 : (burst % 3 == 1) ? 12 : 400;
      for (int cycle_index = 0; cycle_index < 300; cycle_index++) begin
        valid = $urandom_range(3, 0) != 0;
        ready = $urandom_range(2, 0) == 0;
        if (burst % 4 == 3) begin
          bit port_valid[Ports];
          int port_set  [Ports];
          int port_way  [Ports];
          for (int port = 0; port < Ports; port++) begin
            port_valid[port] = $urandom_range(2, 0) != 0;
            port_set[port]   = $urandom_range(lines - 1, 0);
            port_way[port]   = $urandom_range(1, 0);
          end
          step_ports(port_valid, port_set, port_way, ready, cycle_index % 16 == 0);
        end else begin
          step(valid, $urandom_range(lines - 1, 0), burst % 2, ready, cycle_index % 16 == 0);
        end
      end
      step(1'b0, 0, 0, 1'b0, 1'b1);
      idle(longint'($urandom_range(32'd200_000, 32'd10)));
      step(1'b0, 0, 0, 1'b0, 1'b1);
    end
    $display({"tb_suspect: random traffic ended at cycle %0d with %0d deletions, %0d drops",
              " and %0d reuses of expired entries"}, now_cycle, deletions, model_overflow, reuses);
    $display("tb_suspect: %0d cycles with more than one drop", multi_drops);
    check(deletions > 0 && model_overflow > 0 && reuses > 0 && multi_drops > 0,
          "random traffic missed deletions, drops, drops within one cycle or reuses");
    reset_dut();
    step(1'b0, 0, 0, 1'b0, 1'b1);
    end_case();
  endtask

  // Run every case
  initial begin
    err_valid  = '0;
    err_set    = '0;
    err_way    = '0;
    multi_drops = 0;
    same_cycle_deletions = 0;
    del_ready  = 1'b0;
    read_index = '0;
    case_three_in_window();
    case_two_then_late();
    case_window_edges();
    case_overflow();
    case_reuse_expired();
    case_held_request();
    case_late_third_waits();
    case_same_cycle();
    case_random();
    `KLS_UNIT_VERDICT("tb_suspect")
  end

endmodule
