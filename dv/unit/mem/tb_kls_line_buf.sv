// Line buffer testbench
`include "kls_unit.svh"
`include "kls_types.svh"

module tb;

  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall;

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Trackers = Cfg.trackers;
  localparam int unsigned Beats = kls_pkg::BeatsPerLine;
  localparam int unsigned RandomCycles = 20000;
  localparam int unsigned WatchdogCycles = 40000;

  // Write of one source as driven in one cycle
  typedef struct {
    logic    rbeat_valid;
    trk_t    rbeat_trk;
    logic [1:0] rbeat_index;
    beat_t   rbeat_data;
    logic    rbeat_poison;
    logic    wdata_valid;
    trk_t    wdata_trk;
    line_t   wdata;
    poison_t wpoison;
    logic    ack_valid;
    trk_t    ack_trk;
    line_t   ack_data;
    poison_t ack_poison;
    logic    fwd_valid;
    trk_t    fwd_trk;
    line_t   fwd_data;
    poison_t fwd_poison;
  } writes_t;

  logic clk;
  logic rst_n;
  writes_t drive;
  trk_t pipe_trk;
  trk_t out_trk;
  trk_t wb_trk;
  line_t pipe_data;
  line_t out_data;
  line_t wb_data;
  poison_t pipe_poison;
  poison_t out_poison;
  poison_t wb_poison;

  kls_line_buf #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rbeat_valid_i  (drive.rbeat_valid),
      .rbeat_trk_i    (drive.rbeat_trk),
      .rbeat_index_i  (drive.rbeat_index),
      .rbeat_data_i   (drive.rbeat_data),
      .rbeat_poison_i (drive.rbeat_poison),
      .wdata_valid_i  (drive.wdata_valid),
      .wdata_trk_i    (drive.wdata_trk),
      .wdata_i        (drive.wdata),
      .wpoison_i      (drive.wpoison),
      .ack_valid_i    (drive.ack_valid),
      .ack_trk_i      (drive.ack_trk),
      .ack_data_i     (drive.ack_data),
      .ack_poison_i   (drive.ack_poison),
      .fwd_valid_i    (drive.fwd_valid),
      .fwd_trk_i      (drive.fwd_trk),
      .fwd_data_i     (drive.fwd_data),
      .fwd_poison_i   (drive.fwd_poison),
      .iobeat_valid_i (1'b0),
      .iobeat_trk_i   ('0),
      .iobeat_index_i ('0),
      .iobeat_data_i  ('0),
      .iobeat_poison_i(1'b0),
      .ioline_valid_i (1'b0),
      .ioline_trk_i   ('0),
      .ioline_data_i  ('0),
      .ioline_poison_i('0),
      .pipe_trk_i     (pipe_trk),
      .pipe_data_o    (pipe_data),
      .pipe_poison_o  (pipe_poison),
      .out_trk_i      (out_trk),
      .out_data_o     (out_data),
      .out_poison_o   (out_poison),
      .wb_trk_i       (wb_trk),
      .wb_data_o      (wb_data),
      .wb_poison_o    (wb_poison),
      .io_trk_i       ('0),
      .io_data_o      (),
      .io_poison_o    ()
  );

  // Clock and watchdog
  `KLS_UNIT_WATCHDOG("tb_kls_line_buf", WatchdogCycles)

  // Random numbers, the same sequence in every simulator
  int unsigned rng_state;

  function automatic int unsigned random_word();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return random_word() % limit;
  endfunction

  function automatic line_t random_line();
    line_t line;
    for (int unsigned part = 0; part < kls_pkg::LineWidth / 32; part++) begin
      line[part*32+:32] = random_word();
    end
    return line;
  endfunction

  // Reference buffers
  logic        [Beats-1:0][kls_pkg::BeatWidth-1:0] model_data          [Trackers];
  poison_t                                         model_poison        [Trackers];
  logic        [Beats-1:0]                         model_known         [Trackers];
  writes_t                                         in_flight           [       2];

  int unsigned                                     checks;
  int unsigned                                     failed_checks;
  int unsigned                                     same_tracker_cycles;
  int unsigned                                     triple_cycles;
  int unsigned                                     forward_cycles;

  function automatic writes_t no_writes();
    writes_t writes;
    writes.rbeat_valid  = 1'b0;
    writes.rbeat_trk    = '0;
    writes.rbeat_index  = '0;
    writes.rbeat_data   = '0;
    writes.rbeat_poison = 1'b0;
    writes.wdata_valid  = 1'b0;
    writes.wdata_trk    = '0;
    writes.wdata        = '0;
    writes.wpoison      = '0;
    writes.ack_valid    = 1'b0;
    writes.ack_trk      = '0;
    writes.ack_data     = '0;
    writes.ack_poison   = '0;
    writes.fwd_valid    = 1'b0;
    writes.fwd_trk      = '0;
    writes.fwd_data     = '0;
    writes.fwd_poison   = '0;
    return writes;
  endfunction

  // Apply one cycle of writes in the documented order: memory beat, pulled data, ack data. A
  // forwarded line never shares its tracker with another source.
  function automatic void apply(writes_t writes);
    if (writes.fwd_valid) begin
      model_data[writes.fwd_trk]   = writes.fwd_data;
      model_poison[writes.fwd_trk] = writes.fwd_poison;
      model_known[writes.fwd_trk]  = '1;
    end
    if (writes.rbeat_valid) begin
      model_data[writes.rbeat_trk][writes.rbeat_index]   = writes.rbeat_data;
      model_poison[writes.rbeat_trk][writes.rbeat_index] = writes.rbeat_poison;
      model_known[writes.rbeat_trk][writes.rbeat_index]  = 1'b1;
    end
    if (writes.wdata_valid) begin
      model_data[writes.wdata_trk]   = writes.wdata;
      model_poison[writes.wdata_trk] = writes.wpoison;
      model_known[writes.wdata_trk]  = '1;
    end
    if (writes.ack_valid) begin
      model_data[writes.ack_trk]   = writes.ack_data;
      model_poison[writes.ack_trk] = writes.ack_poison;
      model_known[writes.ack_trk]  = '1;
    end
  endfunction

  function automatic void check_port(string name, trk_t tracker, line_t data, poison_t poison);
    logic failed;
    failed = 1'b0;
    checks++;
    for (int unsigned beat = 0; beat < Beats; beat++) begin
      if (model_known[tracker][beat]) begin
        if (data[beat*kls_pkg::BeatWidth+:kls_pkg::BeatWidth] !== model_data[tracker][beat] ||
            poison[beat] !== model_poison[tracker][beat]) begin
          failed = 1'b1;
          $display("ERROR cycle %0d: %s port, tracker %0d beat %0d read %h/%b, expected %h/%b",
                   cycle, name, tracker, beat, data[beat*kls_pkg::BeatWidth+:kls_pkg::BeatWidth],
                   poison[beat], model_data[tracker][beat], model_poison[tracker][beat]);
        end
      end
    end
    if (failed) begin
      failed_checks++;
      if (failed_checks >= 20) begin
        $fatal(1, "tb_kls_line_buf: too many failures");
      end
    end
  endfunction

  // Tracker choice: mostly a small group, so sources often meet on one line
  function automatic trk_t random_tracker();
    if (random_below(4) != 0) begin
      return trk_t'(random_below(4));
    end
    return trk_t'(random_below(Trackers));
  endfunction

  function automatic writes_t random_writes(int unsigned percent);
    writes_t writes;
    writes              = no_writes();
    writes.rbeat_valid  = random_below(100) < percent;
    writes.rbeat_trk    = random_tracker();
    writes.rbeat_index  = 2'(random_below(Beats));
    writes.rbeat_data   = {8{random_word()}};
    writes.rbeat_poison = random_below(8) == 0;
    writes.wdata_valid  = random_below(100) < percent;
    writes.wdata_trk    = random_tracker();
    writes.wdata        = random_line();
    writes.wpoison      = poison_t'(random_below(16));
    writes.ack_valid    = random_below(100) < percent;
    writes.ack_trk      = random_tracker();
    writes.ack_data     = random_line();
    writes.ack_poison   = poison_t'(random_below(16));
    writes.fwd_valid    = random_below(100) < percent;
    writes.fwd_trk      = random_tracker();
    writes.fwd_data     = random_line();
    writes.fwd_poison   = poison_t'(random_below(16));
    if ((writes.rbeat_valid && writes.rbeat_trk == writes.fwd_trk) ||
        (writes.wdata_valid && writes.wdata_trk == writes.fwd_trk) ||
        (writes.ack_valid && writes.ack_trk == writes.fwd_trk)) begin
      writes.fwd_valid = 1'b0;
    end
    return writes;
  endfunction

  // One cycle: retire writes two cycles old into the model, check, then drive new ones
  task automatic step(writes_t writes);
    @(negedge clk);
    if (rst_n) begin
      apply(in_flight[1]);
    end
    in_flight[1] = in_flight[0];
    in_flight[0] = writes;
    pipe_trk = trk_t'(random_below(Trackers));
    out_trk = random_tracker();
    wb_trk = trk_t'(random_below(Trackers));
    drive = writes;
    #1;
    check_port("pipe", pipe_trk, pipe_data, pipe_poison);
    check_port("out", out_trk, out_data, out_poison);
    check_port("wb", wb_trk, wb_data, wb_poison);
    if (writes.rbeat_valid && writes.wdata_valid && writes.ack_valid) begin
      triple_cycles++;
    end
    if (writes.fwd_valid && writes.rbeat_valid && writes.wdata_valid && writes.ack_valid) begin
      forward_cycles++;
    end
    if ((writes.rbeat_valid && writes.wdata_valid && writes.rbeat_trk == writes.wdata_trk) ||
        (writes.rbeat_valid && writes.ack_valid && writes.rbeat_trk == writes.ack_trk) ||
        (writes.wdata_valid && writes.ack_valid && writes.wdata_trk == writes.ack_trk)) begin
      same_tracker_cycles++;
    end
  endtask

  initial begin
    int unsigned seed;
    writes_t writes;

    // Take +seed=N, or else a number drawn from the simulator's own seed
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = $urandom;
    end
    rng_state = (seed == 0) ? 32'h1 : seed;
    $display("tb_kls_line_buf: seed %0d, %0d random cycles", seed, RandomCycles);

    cycle = 0;
    checks = 0;
    failed_checks = 0;
    same_tracker_cycles = 0;
    triple_cycles = 0;
    forward_cycles = 0;
    drive = no_writes();
    in_flight[0] = no_writes();
    in_flight[1] = no_writes();
    pipe_trk = '0;
    out_trk = '0;
    wb_trk = '0;
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      model_known[tracker] = '0;
    end
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Fill every buffer through the pulled-data port
    $display("tb_kls_line_buf: filling %0d buffers", Trackers);
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      writes = no_writes();
      writes.wdata_valid = 1'b1;
      writes.wdata_trk = trk_t'(tracker);
      writes.wdata = random_line();
      writes.wpoison = '0;
      step(writes);
    end

    // All three sources on different trackers, then on one tracker
    $display("tb_kls_line_buf: directed same-cycle writes");
    for (int unsigned round = 0; round < 64; round++) begin
      trk_t base;
      base   = trk_t'(random_below(Trackers - 2));
      writes = random_writes(100);
      case (round % 4)
        0: begin
          writes.rbeat_trk = base;
          writes.wdata_trk = base + trk_t'(1);
          writes.ack_trk   = base + trk_t'(2);
        end
        1: begin
          writes.rbeat_trk = base;
          writes.wdata_trk = base;
          writes.ack_trk   = base;
        end
        2: begin
          writes.rbeat_trk = base;
          writes.wdata_trk = base;
          writes.ack_trk   = base + trk_t'(1);
        end
        default: begin
          writes.rbeat_trk = base;
          writes.wdata_trk = base + trk_t'(1);
          writes.ack_trk   = base;
        end
      endcase
      writes.fwd_valid = 1'b0;
      step(writes);
      step(no_writes());
      step(no_writes());
    end

    // Forwarded lines beside the three other sources, then back to back on one tracker
    $display("tb_kls_line_buf: forwarded lines");
    for (int unsigned round = 0; round < 32; round++) begin
      trk_t base;
      base = trk_t'(random_below(Trackers - 3));
      writes = random_writes(100);
      writes.rbeat_trk = base;
      writes.wdata_trk = base + trk_t'(1);
      writes.ack_trk = base + trk_t'(2);
      writes.fwd_valid = 1'b1;
      writes.fwd_trk = base + trk_t'(3);
      step(writes);
    end
    for (int unsigned round = 0; round < 8; round++) begin
      writes = no_writes();
      writes.fwd_valid = 1'b1;
      writes.fwd_trk = 7;
      writes.fwd_data = random_line();
      writes.fwd_poison = poison_t'(random_below(16));
      step(writes);
    end

    // Back-to-back writes to one tracker from each source in turn
    $display("tb_kls_line_buf: back-to-back writes to one tracker");
    for (int unsigned round = 0; round < 32; round++) begin
      writes = random_writes(100);
      writes.rbeat_trk = 5;
      writes.wdata_trk = 5;
      writes.ack_trk = 5;
      writes.wdata_valid = (round % 3) == 0;
      writes.ack_valid = (round % 3) == 1;
      writes.fwd_valid = 1'b0;
      step(writes);
    end

    // Random traffic
    $display("tb_kls_line_buf: random traffic");
    for (int unsigned index = 0; index < RandomCycles; index++) begin
      step(random_writes(index < RandomCycles / 2 ? 50 : 90));
      if (index % 5000 == 4999) begin
        $display("tb_kls_line_buf: %0d cycles, %0d checks, %0d failed", index + 1, checks,
                 failed_checks);
      end
    end

    // Drain and read every tracker on every port
    step(no_writes());
    step(no_writes());
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      @(negedge clk);
      pipe_trk = trk_t'(tracker);
      out_trk  = trk_t'(tracker);
      wb_trk   = trk_t'(tracker);
      #1;
      check_port("pipe", pipe_trk, pipe_data, pipe_poison);
      check_port("out", out_trk, out_data, out_poison);
      check_port("wb", wb_trk, wb_data, wb_poison);
    end

    $display("tb_kls_line_buf: %0d cycles with all three sources, %0d with two on one tracker",
             triple_cycles, same_tracker_cycles);
    checks++;
    $display("tb_kls_line_buf: %0d cycles with a forwarded line beside all three sources",
             forward_cycles);
    if (triple_cycles == 0 || same_tracker_cycles == 0 || forward_cycles == 0) begin
      failed_checks++;
      $display("ERROR: the stimulus never wrote from several sources at once");
    end
    $display("tb_kls_line_buf: %0d passed, %0d failed", checks - failed_checks, failed_checks);
    if (failed_checks != 0) begin
      $fatal(1, "tb_kls_line_buf: FAILED");
    end
    $display("tb_kls_line_buf: PASSED");
    $finish;
  end

endmodule
