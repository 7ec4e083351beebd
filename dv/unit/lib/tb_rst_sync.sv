// Reset synchronizer testbench
module tb_rst_sync;

  localparam int unsigned Stages = 2;
  localparam int unsigned Trials = 200;

  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  logic        rst_sync_n;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  kls_rst_sync #(
      .Stages(Stages)
  ) u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  // Report a failed check
  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors <= 10) begin
        $error("tb_rst_sync: %s", message);
      end
    end
  endfunction

  // Count rising edges until release
  task automatic expect_release(int unsigned trial);
    int unsigned edges;
    edges = 0;
    while (!rst_sync_n && edges <= Stages + 2) begin
      @(posedge clk);
      #1;
      edges++;
    end
    check(edges == Stages, $sformatf(
          "trial %0d: released after %0d edges, expected %0d", trial, edges, Stages));
  endtask

  // Assert and release at random points of the cycle
  initial begin
    int unsigned assert_delay;
    int unsigned low_cycles;
    int unsigned release_delay;
    #3 rst_n = 1'b0;
    #1 check(rst_sync_n === 1'b0, "output not low after the first assertion");
    repeat (3) @(posedge clk);

    for (int unsigned trial = 0; trial < Trials; trial++) begin
      // Release away from the clock edge
      release_delay = $urandom_range(1, 8);
      @(posedge clk);
      #(release_delay);
      rst_n = 1'b1;
      check(rst_sync_n === 1'b0, $sformatf("trial %0d: output followed the release", trial));
      expect_release(trial);

      // Stay out of reset a while
      repeat ($urandom_range(
          0, 5
      )) begin
        @(posedge clk);
        #1 check(rst_sync_n === 1'b1, $sformatf("trial %0d: output dropped", trial));
      end

      // Assert without a clock edge and hold
      assert_delay = $urandom_range(1, 8);
      @(posedge clk);
      #(assert_delay);
      rst_n = 1'b0;
      #1;
      check(rst_sync_n === 1'b0, $sformatf("trial %0d: assertion waited for the clock", trial));
      low_cycles = $urandom_range(0, 4);
      repeat (low_cycles) begin
        @(posedge clk);
        #1 check(rst_sync_n === 1'b0, $sformatf("trial %0d: released during reset", trial));
      end
    end

    if (errors == 0) begin
      $display("tb_rst_sync: PASS, %0d resets", Trials);
    end else begin
      $error("tb_rst_sync: FAIL, %0d checks failed", errors);
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    #(Trials * 200);
    $fatal(1, "tb_rst_sync: watchdog expired");
  end

endmodule
