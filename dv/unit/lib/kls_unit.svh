// Unit testbench helpers
`ifndef KLS_UNIT_SVH
`define KLS_UNIT_SVH

// Clock, reset and cycle count, with the cycle watchdog
`define KLS_UNIT_CLOCK(NAME, HALF_PERIOD, WATCHDOG) \
  logic            clk = 1'b0; \
  logic            rst_n = 1'b0; \
  longint unsigned cycle = 0; \
  \
  always #(HALF_PERIOD) clk = ~clk; \
  \
  always @(posedge clk) begin \
    cycle <= cycle + 1; \
    if (cycle > (WATCHDOG)) begin \
      $fatal(1, "%s: watchdog expired after %0d cycles", NAME, cycle); \
    end \
  end

// Check bookkeeping by test case
// Only the first SHOWN failed checks are printed, so a broken unit does not flood the log.
`define KLS_UNIT_CASES(NAME, SHOWN, CYCLE) \
  int unsigned errors = 0; \
  int unsigned cases_passed = 0; \
  int unsigned cases_failed = 0; \
  int unsigned case_errors; \
  string       case_name; \
  \
  function automatic void check(bit condition, string message); \
    if (!condition) begin \
      errors++; \
      if (errors <= (SHOWN)) begin \
        $display("%s: ERROR at cycle %0d in %s: %s", NAME, CYCLE, case_name, message); \
      end \
    end \
  endfunction \
  \
  task automatic begin_case(string name); \
    case_name   = name; \
    case_errors = errors; \
    $display("%s: case %s", NAME, name); \
  endtask \
  \
  task automatic end_case(); \
    if (errors == case_errors) begin \
      cases_passed++; \
      $display("%s: case %s passed", NAME, case_name); \
    end else begin \
      cases_failed++; \
      $display("%s: case %s FAILED with %0d errors", NAME, case_name, errors - case_errors); \
    end \
  endtask

// Final verdict over the cases
`define KLS_UNIT_VERDICT(NAME) \
  begin \
    $display("%s: %0d passed, %0d failed", NAME, cases_passed, cases_failed); \
    if (cases_failed == 0) begin \
      $display("%s: PASS", NAME); \
    end else begin \
      $error("%s: FAIL", NAME); \
    end \
    $finish; \
  end

// Clock and watchdog of the testbenches that count failures instead of cases
`define KLS_UNIT_WATCHDOG(NAME, WATCHDOG) \
  int unsigned cycle; \
  \
  initial clk = 1'b0; \
  always #5 clk = ~clk; \
  \
  always @(posedge clk) begin \
    cycle <= cycle + 1; \
    if (cycle > (WATCHDOG)) begin \
      $fatal(1, "%s: watchdog expired after %0d cycles", NAME, cycle); \
    end \
  end

// Count a failed check and stop after twenty
`define KLS_UNIT_FAIL(NAME) \
  task automatic fail(string message); \
    failures++; \
    $display("ERROR cycle %0d: %s", cycle, message); \
    if (failures >= 20) begin \
      $fatal(1, "%s: too many failures", NAME); \
    end \
  endtask

`endif
