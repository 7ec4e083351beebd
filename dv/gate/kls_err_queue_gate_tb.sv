// Error queue netlist from X
`timescale 1ns / 10ps

module kls_err_queue_gate_tb;

  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgFull;
  localparam int unsigned Sources = kls_pkg::ErrSources;
  localparam int unsigned CodeWidth = $bits(kls_pkg::err_e);
  localparam int unsigned SetWidth = kls_pkg::set_width(Cfg);
  localparam int unsigned WayWidth = kls_pkg::way_width(Cfg);
  localparam int unsigned ReportWidth = CodeWidth + SetWidth + WayWidth;
  localparam int unsigned DropWidth = kls_pkg::ErrDropWidth;
  localparam int unsigned ResetCycles = 10;
  localparam int unsigned IdleCycles = 400;
  localparam int unsigned DrainCycles = 40;

  logic                                    clk = 1'b0;
  logic                                    rst_n = 1'b0;
  logic [    Sources-1:0]                  report_valid = '0;
  logic [    Sources-1:0][ReportWidth-1:0] report = '0;
  logic                                    valid;
  logic [ReportWidth-1:0]                  report_out;
  logic [  DropWidth-1:0]                  dropped;

  kls_err_queue_full dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .report_valid_i(report_valid),
      .report_i      (report),
      .valid_o       (valid),
      .report_o      (report_out),
      .dropped_o     (dropped)
  );

  always #1.5625 clk = !clk;

  // Expected reports, one group for each cycle that offered some
  // Reports of one cycle may leave in any order, so each leaving one is sought in the oldest group.
  typedef logic [ReportWidth-1:0] report_t;
  report_t expected[$][$];
  bit checking = 1'b0;
  int unsigned errors = 0;
  int unsigned cycles_checked = 0;
  int unsigned reports_seen = 0;
  int unsigned data_unknown_idle = 0;

  // Check the outputs after each rising edge
  always @(posedge clk) begin
    #0.5;
    if (checking) begin
      cycles_checked++;
      if ($isunknown({valid, dropped})) begin
        errors++;
        $display("gatesim: cycle %0d: unknown control output valid %b dropped %b", cycles_checked,
                 valid, dropped);
      end else begin
        if (dropped != '0) begin
          errors++;
          $display("gatesim: cycle %0d: %0d reports dropped with a free queue", cycles_checked,
                   dropped);
        end
        if (valid) check_report();
        else if ($isunknown(report_out)) data_unknown_idle++;
      end
    end
  end

  task automatic check_report();
    int found = -1;
    if ($isunknown(report_out)) begin
      errors++;
      $display("gatesim: cycle %0d: unknown report %b while valid", cycles_checked, report_out);
      return;
    end
    if (expected.size() == 0) begin
      errors++;
      $display("gatesim: cycle %0d: report %h with none expected", cycles_checked, report_out);
      return;
    end
    for (int index = 0; index < expected[0].size(); index++) begin
      if (found < 0 && expected[0][index] == report_out) found = index;
    end
    if (found < 0) begin
      errors++;
      $display("gatesim: cycle %0d: report %h is not among the oldest reports", cycles_checked,
               report_out);
      return;
    end
    reports_seen++;
    expected[0].delete(found);
    if (expected[0].size() == 0) expected.pop_front();
  endtask

  // Offer one cycle of reports from the given sources
  task automatic offer(input logic [Sources-1:0] sources);
    report_t group[$];
    @(negedge clk);
    for (int source = 0; source < Sources; source++) begin
      report[source] = sources[source] ? report_t'($urandom) : report_t'(0);
      if (sources[source]) group.push_back(report[source]);
    end
    report_valid = sources;
    if (group.size() != 0) expected.push_back(group);
    @(negedge clk);
    report_valid = '0;
    report = '0;
  endtask

  initial begin
    automatic int unsigned offered = 0;
    void'($urandom(1));

    // Hold reset with idle inputs
    $display("gatesim: reset for %0d cycles", ResetCycles);
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    checking = 1'b1;

    // Stay idle
    $display("gatesim: idle for %0d cycles", IdleCycles);
    repeat (IdleCycles) @(negedge clk);

    // Send single reports from each source, then a few cycles of several
    $display("gatesim: reports from each source, then groups");
    for (int source = 0; source < Sources; source++) begin
      offer(Sources'(1) << source);
      offered++;
    end
    repeat (8) @(negedge clk);
    offer(Sources'('b101_0000_0011));
    offer(Sources'('b000_1110_0000));
    offer(Sources'('b010_0000_1000));
    offered += 9;

    // Drain and finish
    repeat (DrainCycles) @(negedge clk);
    if (expected.size() != 0) begin
      errors++;
      $display("gatesim: %0d report groups never left", expected.size());
    end
    if (reports_seen != offered) begin
      errors++;
      $display("gatesim: %0d reports seen of %0d offered", reports_seen, offered);
    end
    $display("gatesim: %0d cycles checked after reset, %0d reports passed", cycles_checked,
             reports_seen);
    $display("gatesim: report data unknown while not valid in %0d idle cycles", data_unknown_idle);
    if (errors != 0) $fatal(1, "gatesim: kls_err_queue_full failed with %0d errors", errors);
    $display("gatesim: kls_err_queue_full passed");
    $finish;
  end

endmodule
