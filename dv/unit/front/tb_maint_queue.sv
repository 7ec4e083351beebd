// Maintenance sequencer deletion queue testbench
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
  localparam int unsigned SettleCycles = 100;
  localparam longint unsigned WatchdogCycles = 20_000;

  typedef struct packed {
    set_t set;
    way_t way;
  } entry_ref_t;

  // Clock, reset and cycle count
  `KLS_UNIT_CLOCK("tb_maint_queue", 5, WatchdogCycles)

  // Device under test
  logic                       cmd_valid;
  kls_pkg::maint_cmd_t        cmd;
  logic                       cmd_ready;
  logic                       done_valid;
  logic                [63:0] done_data;
  logic                       del_valid;
  set_t                       del_set;
  way_t                       del_way;
  logic                       del_suspect;
  logic                       del_ready;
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
      .del_valid_i       (del_valid),
      .del_set_i         (del_set),
      .del_way_i         (del_way),
      .del_suspect_i     (del_suspect),
      .del_ready_o       (del_ready),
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

  // Record every map pass and answer it as a way that is already deleted
  // That answer ends a deletion at its map pass, so each request shows as exactly one pass.
  entry_ref_t      passes    [$];
  longint unsigned result_due[$];

  // A map pass carries the set, the way and the command and leaves every other field zero.
  function automatic issue_t map_pass(issue_t seen);
    issue_t expected;
    expected = '0;
    expected.tracker = trk_t'(MaintTracker);
    expected.pass = kls_pkg::PassMaint;
    expected.op = seen.op;
    expected.addr = line_addr_t'(set_t'(seen.addr));
    expected.way = seen.way;
    expected.maint_op = kls_pkg::MaintDelete;
    return expected;
  endfunction

  always @(posedge clk) begin
    if (rst_n && pass_valid && pass_ready) begin
      passes.push_back('{set: set_t'(pass.addr), way: pass.way});
      result_due.push_back(cycle + PassToResult);
      if (pass != map_pass(pass)) begin
        $display("tb_maint_queue: ERROR at cycle %0d: map pass %p, expected %p", cycle, pass,
                 map_pass(pass));
        errors++;
      end
    end
  end

  always @(negedge clk) begin
    result_valid = 1'b0;
    if (result_due.size() != 0 && cycle >= result_due[0]) begin
      void'(result_due.pop_front());
      result_valid = 1'b1;
    end
  end

  // No internal deletion is answered on the register response
  always @(posedge clk) begin
    if (rst_n && done_valid) begin
      $display("tb_maint_queue: ERROR at cycle %0d: answer %h for an internal deletion", cycle,
               done_data);
      errors++;
    end
  end

  // Offer one request for a number of cycles, as reads of its set repeat it
  task automatic request(entry_ref_t target, int unsigned cycles);
    for (int unsigned index = 0; index < cycles; index++) begin
      @(negedge clk);
      del_valid = 1'b1;
      del_set   = target.set;
      del_way   = target.way;
    end
    @(negedge clk);
    del_valid = 1'b0;
  endtask

  // Let every queued deletion run and compare the map passes with the expected ones
  task automatic drain_and_compare(entry_ref_t expected[$]);
    pass_ready = 1'b1;
    repeat (SettleCycles) @(negedge clk);
    check(!busy, "sequencer still busy after the queue drained");
    check(passes.size() == expected.size(), $sformatf(
          "%0d map passes, expected %0d", passes.size(), expected.size()));
    foreach (expected[index]) begin
      if (index < passes.size()) begin
        check(passes[index] == expected[index], $sformatf(
              "pass %0d for set %0d way %0d, expected set %0d way %0d",
              index,
              passes[index].set,
              passes[index].way,
              expected[index].set,
              expected[index].way
              ));
      end
    end
    passes.delete();
    pass_ready = 1'b0;
  endtask

  entry_ref_t first;
  entry_ref_t second;
  entry_ref_t third;

  initial begin
    cmd_valid = 1'b0;
    cmd = '0;
    del_valid = 1'b0;
    del_set = '0;
    del_way = '0;
    del_suspect = 1'b0;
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
    admit_ready = 1'b0;
    flushed = 1'b0;
    retired = 1'b0;
    first = '{set: set_t'(37), way: way_t'(2)};
    second = '{set: set_t'(200), way: way_t'(Ways - 1)};
    third = '{set: set_t'(5), way: way_t'(0)};
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Repeat one request while the map pass is held
    begin_case("repeated_request");
    request(first, 6);
    drain_and_compare('{first});
    end_case();

    // Repeat two requests in turn while the map pass is held
    begin_case("two_repeated_requests");
    request(second, 3);
    request(third, 5);
    drain_and_compare('{second, third});
    end_case();

    // Ask again for an entry whose deletion has run
    begin_case("request_after_deletion");
    request(first, 1);
    drain_and_compare('{first});
    request(first, 2);
    drain_and_compare('{first});
    end_case();

    `KLS_UNIT_VERDICT("tb_maint_queue")
  end

endmodule
