// I/O response unit testbench
`include "kls_types.svh"
`include "kls_unit.svh"

module tb_io_rsp;

  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall;
  localparam int unsigned Trackers = Cfg.trackers;
  localparam int unsigned RandomCycles = 20_000;

  `KLS_CHANNEL_TYPES(Cfg)
  `KLS_UNIT_CLOCK("tb_io_rsp", 5, 100_000)
  `KLS_UNIT_CASES("tb_io_rsp", 20, cycle)

  typedef logic [kls_pkg::tracker_width(Cfg)-1:0] trk_t;
  typedef logic [Trackers-1:0] trk_vec_t;

  // Device under test
  trk_vec_t                     pull_open;
  trk_vec_t                     comp_open;
  trk_vec_t                     send_open;
  logic     [Trackers-1:0][7:0] txn;
  trk_vec_t                     pull_mask;
  trk_vec_t                     comp_mask;
  trk_vec_t                     send_mask;
  trk_t                         lb_trk;
  logic     [      1023:0]      lb_data;
  logic     [         3:0]      lb_poison;
  logic                         rsp_valid;
  io_rsp_t                      rsp;
  logic                         rsp_ready;

  kls_io_rsp #(
      .Cfg     (Cfg),
      .io_rsp_t(io_rsp_t)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .pull_open_i   (pull_open),
      .comp_open_i   (comp_open),
      .send_open_i   (send_open),
      .txn_i         (txn),
      .pull_mask_o   (pull_mask),
      .comp_mask_o   (comp_mask),
      .send_mask_o   (send_mask),
      .lb_trk_o      (lb_trk),
      .lb_data_i     (lb_data),
      .lb_poison_i   (lb_poison),
      .io_rsp_valid_o(rsp_valid),
      .io_rsp_o      (rsp),
      .io_rsp_ready_i(rsp_ready)
  );

  // Line buffer model: every tracker's line is a function of its id
  logic [1023:0] lines  [Trackers];
  logic [   3:0] poisons[Trackers];

  assign lb_data   = (int'(lb_trk) < int'(Trackers)) ? lines[lb_trk] : '0;
  assign lb_poison = (int'(lb_trk) < int'(Trackers)) ? poisons[lb_trk] : '0;

  // Reference state of the message on the channel
  bit               busy;
  io_rsp_t          held;
  int               beat;
  int               last_transfer;
  int               messages;
  int               idle_waits;
  bit               rsp_ready_steady;
  bit               released;
  trk_t             released_trk;
  kls_pkg::io_rsp_e released_kind;

  // The tracker drops its offer at the edge of the last transfer
  task automatic next_cycle();
    @(negedge clk);
    if (released) begin
      pull_open[released_trk] &= !(released_kind == kls_pkg::IoRspPull);
      comp_open[released_trk] &= !(released_kind == kls_pkg::IoRspComp);
      send_open[released_trk] &= !(released_kind == kls_pkg::IoRspData);
      released = 1'b0;
    end
  endtask

  task automatic reset_dut();
    pull_open = '0;
    comp_open = '0;
    send_open = '0;
    rsp_ready = 1'b0;
    for (int index = 0; index < int'(Trackers); index++) begin
      txn[index] = 8'($urandom);
      lines[index] = {32{$urandom}};
      poisons[index] = 4'($urandom);
    end
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    busy = 1'b0;
    released = 1'b0;
    beat = 0;
    messages = 0;
    idle_waits = 0;
    @(negedge clk);
  endtask

  // Check one cycle, just before the edge
  task automatic check_cycle();
    bit   transfer;
    trk_t trk;
    #1;
    transfer = rsp_valid && rsp_ready;
    check(pull_mask == '0 || (transfer && rsp.rsp == kls_pkg::IoRspPull),
          "pull mask without a pull");
    check(comp_mask == '0 || (transfer && rsp.rsp == kls_pkg::IoRspComp),
          "completion mask without one");
    check(send_mask == '0 || (transfer && rsp.rsp == kls_pkg::IoRspData && rsp.beat == 2'd3),
          "line mask before the last beat");
    if (!rsp_valid) begin
      check(!busy, "valid withdrawn before its transfer");
      if (pull_open != '0 || comp_open != '0 || send_open != '0) begin
        idle_waits++;
      end
      return;
    end
    trk = rsp.tracker;
    if (busy) begin
      check(rsp.rsp == held.rsp && rsp.tracker == held.tracker && rsp.txn_id == held.txn_id,
            "message changed before its transfer");
      if (held.rsp == kls_pkg::IoRspData) begin
        check(int'(rsp.beat) == beat, $sformatf("beat %0d where %0d was due", rsp.beat, beat));
      end
    end else begin
      check(
          rsp.rsp == kls_pkg::IoRspData ? send_open[trk] :
            rsp.rsp == kls_pkg::IoRspComp ? comp_open[trk] : pull_open[trk],
          $sformatf("message %0d for tracker %0d that offers none", rsp.rsp, trk));
      check(rsp.rsp != kls_pkg::IoRspData || rsp.beat == 2'd0, "a line starts past beat 0");
      busy = 1'b1;
      held = rsp;
      beat = 0;
    end
    check(rsp.txn_id == txn[trk], "txn id of another tracker");
    if (rsp.rsp == kls_pkg::IoRspData) begin
      check(
          rsp.data == lines[trk][256*rsp.beat+:256] && rsp.poison == poisons[trk][rsp.beat] &&
            rsp.last == (rsp.beat == 2'd3),
          $sformatf("beat %0d of tracker %0d carries other data", rsp.beat, trk));
      if (transfer && busy && beat > 0) begin
        check(last_transfer == int'(cycle) - 1 || !rsp_ready_steady,
              "beats of a line not back to back");
      end
    end else begin
      check(rsp.data == '0 && rsp.beat == '0 && !rsp.last && !rsp.poison,
            "a dataless response carries beat fields");
    end
    if (transfer) begin
      last_transfer = int'(cycle);
      if (rsp.rsp != kls_pkg::IoRspData || rsp.beat == 2'd3) begin
        check((pull_mask | comp_mask | send_mask) == (Trackers'(1) << trk),
              "the last transfer did not release its tracker");
        busy = 1'b0;
        messages++;
        released = 1'b1;
        released_trk = trk;
        released_kind = rsp.rsp;
      end else begin
        beat++;
      end
    end
  endtask

  task automatic run(int cycles, int offer_percent, int ready_percent);
    for (int step = 0; step < cycles; step++) begin
      if ($urandom_range(99) < offer_percent) begin
        int trk;
        trk = $urandom_range(Trackers - 1);
        if (!(busy && held.tracker == trk_t'(trk))) begin
          case ($urandom_range(
              2
          ))
            0: pull_open[trk] = 1'b1;
            1: comp_open[trk] = 1'b1;
            default: send_open[trk] = 1'b1;
          endcase
        end
      end
      rsp_ready = ($urandom_range(99) < ready_percent);
      check_cycle();
      next_cycle();
    end
  endtask

  task automatic case_one_line();
    begin_case("one_line");
    reset_dut();
    rsp_ready_steady = 1'b1;
    send_open[9] = 1'b1;
    rsp_ready = 1'b1;
    for (int step = 0; step < 10; step++) begin
      check_cycle();
      next_cycle();
    end
    check(messages == 1 && send_open == '0, $sformatf("%0d messages sent for one line", messages));
    end_case();
  endtask

  task automatic case_random_backpressure();
    begin_case("random_backpressure");
    reset_dut();
    rsp_ready_steady = 1'b0;
    run(RandomCycles, 20, 60);
    run(2000, 0, 100);
    check(pull_open == '0 && comp_open == '0 && send_open == '0,
          "messages left unsent after the drain");
    $display("tb_io_rsp: %0d messages sent", messages);
    check(messages > 1000, "too few messages sent");
    end_case();
  endtask

  initial begin
    case_one_line();
    case_random_backpressure();
    `KLS_UNIT_VERDICT("tb_io_rsp")
  end

endmodule
