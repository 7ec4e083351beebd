// FIFO testbench
module tb_fifo;

  localparam int unsigned Configs = 4;
  localparam int unsigned DepthList[Configs] = '{1, 2, 5, 8};
  localparam int unsigned Cycles = 20_000;
  localparam int unsigned ResetCycle = 12_000;

  typedef logic [15:0] item_t;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned errors = 0;
  bit          finished     [Configs];

  always #5 clk = ~clk;

  // Report a failed check
  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors <= 10) begin
        $error("tb_fifo: %s", message);
      end
    end
  endfunction

  for (genvar config_index = 0; config_index < Configs; config_index++) begin : gen_config
    localparam int unsigned Depth = DepthList[config_index];
    localparam int unsigned CountWidth = $clog2(Depth + 1);

    logic                   push_valid;
    logic                   push_ready;
    item_t                  push_data;
    logic                   pop_valid;
    logic                   pop_ready;
    item_t                  pop_data;
    logic                   full;
    logic                   empty;
    logic  [CountWidth-1:0] count;

    kls_fifo #(
        .T    (item_t),
        .Depth(Depth)
    ) u_dut (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .push_valid_i(push_valid),
        .push_ready_o(push_ready),
        .push_data_i (push_data),
        .pop_valid_o (pop_valid),
        .pop_ready_i (pop_ready),
        .pop_data_o  (pop_data),
        .full_o      (full),
        .empty_o     (empty),
        .count_o     (count)
    );

    // Drive at the falling edge, against a queue that runs one edge ahead
    initial begin
      item_t model[$];
      int unsigned push_percent;
      int unsigned pop_percent;
      int unsigned full_cycles;
      int unsigned empty_cycles;
      int unsigned refused_pushes;
      int unsigned both_cycles;
      int unsigned pushes;
      int unsigned pops;
      full_cycles = 0;
      empty_cycles = 0;
      refused_pushes = 0;
      both_cycles = 0;
      pushes = 0;
      pops = 0;
      push_valid = 1'b0;
      pop_ready = 1'b0;
      push_data = '0;

      @(posedge rst_n);
      for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
        @(negedge clk);

        // Reset in mid-traffic
        if (cycle == ResetCycle) begin
          rst_n = 1'b0;
          model.delete();
          #1;
          check(empty && !full && count == '0 && !pop_valid && push_ready, $sformatf(
                "depth %0d: not empty during reset", Depth));
        end else if (cycle == ResetCycle + 3) begin
          rst_n = 1'b1;
        end

        // Compare the outputs with the queue
        check(count == CountWidth'(model.size()), $sformatf(
              "depth %0d cycle %0d: count %0d, expected %0d", Depth, cycle, count, model.size()));
        check(full == (model.size() == Depth) && empty == (model.size() == 0), $sformatf(
              "depth %0d cycle %0d: full %b empty %b with %0d entries",
              Depth,
              cycle,
              full,
              empty,
              model.size()
              ));
        check(pop_valid == (model.size() != 0) && push_ready == (model.size() != Depth), $sformatf(
              "depth %0d cycle %0d: handshake outputs wrong", Depth, cycle));
        if (model.size() != 0) begin
          check(pop_data == model[0], $sformatf(
                "depth %0d cycle %0d: popped %h, expected %h", Depth, cycle, pop_data, model[0]));
        end
        full_cycles += int'(full);
        empty_cycles += int'(empty);

        // Change the push and pop rates every 500 cycles
        if (cycle % 500 == 0) begin
          push_percent = $urandom_range(100);
          pop_percent  = $urandom_range(100);
        end

        // Choose this cycle's inputs
        push_valid = ($urandom_range(99) < push_percent);
        pop_ready  = ($urandom_range(99) < pop_percent);
        push_data  = item_t'($urandom);
        if (!rst_n) begin
          continue;
        end

        // Apply the handshakes of the coming edge to the queue
        refused_pushes += int'(push_valid && !push_ready);
        both_cycles += int'(push_valid && push_ready && pop_valid && pop_ready);
        if (pop_valid && pop_ready) begin
          void'(model.pop_front());
          pops++;
        end
        if (push_valid && push_ready) begin
          model.push_back(push_data);
          pushes++;
        end
      end

      push_valid = 1'b0;
      pop_ready  = 1'b0;
      // A single entry is never pushed and popped on one edge, because ready is low when full
      check(
          full_cycles > 0 && empty_cycles > 0 && refused_pushes > 0 && (both_cycles > 0 || Depth == 1),
          $sformatf(
          "depth %0d: full %0d, empty %0d, refused %0d, both %0d cycles",
          Depth,
          full_cycles,
          empty_cycles,
          refused_pushes,
          both_cycles
          ));
      $display("tb_fifo: depth %0d, %0d pushes, %0d pops, %0d full and %0d empty cycles", Depth,
               pushes, pops, full_cycles, empty_cycles);
      finished[config_index] = 1'b1;
    end
  end

  // Release reset, then wait for every depth
  initial begin
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles + 100) @(posedge clk);
    check(finished.sum() with (int'(item)) == Configs, "watchdog expired");
    if (errors == 0) begin
      $display("tb_fifo: PASS");
    end else begin
      $error("tb_fifo: FAIL, %0d checks failed", errors);
    end
    $finish;
  end

endmodule
