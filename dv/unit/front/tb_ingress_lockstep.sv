// Ingress lockstep testbench
`include "kls_unit.svh"
`include "kls_types.svh"

module tb_ingress_lockstep #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall
);

  `KLS_CHANNEL_TYPES(Cfg)
  `KLS_SLICE_TYPES(Cfg)
  `KLS_PORT_TYPES(Cfg)

  localparam int unsigned Partitions = Cfg.partitions;
  localparam int unsigned Entries = Cfg.ingress_entries;
  localparam int unsigned RequestTrackers = Cfg.trackers - 1;
  localparam longint unsigned DefaultCycles = 200_000;
  localparam longint unsigned WatchdogCycles = 100_000_000;
  localparam int unsigned PhaseCycles = 2_000;
  localparam int unsigned CountWidth = $clog2(Entries + 1);

  `KLS_UNIT_CLOCK("tb_ingress_lockstep", 5, WatchdogCycles)

  // Shared stimulus
  logic          core_req_valid;
  core_req_t     core_req;
  logic          io_req_valid;
  io_req_t       io_req;
  logic          enable;
  logic          init_done;
  part_cfg_t     part_cfg        [Partitions];
  logic          free_valid;
  trk_t          free_tracker;
  part_vec_t     pool_available;
  logic          retire_valid;
  part_t         retire_part;

  // Outputs of both designs
  part_vec_t     core_ready_ref;
  part_vec_t     io_ready_ref;
  logic          admit_valid_ref;
  admit_t        admit_ref;
  logic          error_valid_ref;
  kls_pkg::err_e error_ref;
  part_vec_t     core_ready_new;
  part_vec_t     io_ready_new;
  logic          admit_valid_new;
  admit_t        admit_new;
  logic          error_valid_new;
  kls_pkg::err_e error_new;

  ref_ingress #(
      .Cfg       (Cfg),
      .core_req_t(core_req_t),
      .io_req_t  (io_req_t),
      .part_cfg_t(part_cfg_t),
      .admit_t   (admit_t)
  ) u_ref (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .core_req_valid_i(core_req_valid),
      .core_req_i      (core_req),
      .core_req_ready_o(core_ready_ref),
      .io_req_valid_i  (io_req_valid),
      .io_req_i        (io_req),
      .io_req_ready_o  (io_ready_ref),
      .enable_i        (enable),
      .init_done_i     (init_done),
      .part_cfg_i      (part_cfg),
      .free_valid_i    (free_valid),
      .free_tracker_i  (free_tracker),
      .maint_busy_i    (1'b0),
      .pool_available_i(pool_available),
      .admit_valid_o   (admit_valid_ref),
      .admit_o         (admit_ref),
      .retire_valid_i  (retire_valid),
      .retire_part_i   (retire_part),
      .error_valid_o   (error_valid_ref),
      .error_o         (error_ref)
  );

  kls_ingress #(
      .Cfg       (Cfg),
      .core_req_t(core_req_t),
      .io_req_t  (io_req_t),
      .part_cfg_t(part_cfg_t),
      .admit_t   (admit_t)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .core_req_valid_i(core_req_valid),
      .core_req_i      (core_req),
      .core_req_ready_o(core_ready_new),
      .io_req_valid_i  (io_req_valid),
      .io_req_i        (io_req),
      .io_req_ready_o  (io_ready_new),
      .enable_i        (enable),
      .init_done_i     (init_done),
      .part_cfg_i      (part_cfg),
      .free_valid_i    (free_valid),
      .free_tracker_i  (free_tracker),
      .maint_busy_i    (1'b0),
      .pool_available_i(pool_available),
      .admit_valid_o   (admit_valid_new),
      .admit_o         (admit_new),
      .retire_valid_i  (retire_valid),
      .retire_part_i   (retire_part),
      .error_valid_o   (error_valid_new),
      .error_o         (error_new)
  );

  // Traffic knobs, redrawn every phase
  int unsigned     core_percent;
  int unsigned     io_percent;
  int unsigned     bad_percent;
  int unsigned     free_percent;
  int unsigned     retire_percent;
  int unsigned     hot_percent;
  part_t           hot_part;
  int unsigned     part_span;

  // Trackers held per partition, from the reference's admissions
  int unsigned     held                   [Partitions];

  // Coverage of the cases that matter to the precompute
  longint unsigned mismatches = 0;
  longint unsigned resets = 0;
  longint unsigned limit_changes = 0;
  longint unsigned both_open = 0;
  longint unsigned core_only = 0;
  longint unsigned io_only = 0;
  longint unsigned closed = 0;
  longint unsigned two_arrivals = 0;
  longint unsigned same_part_arrivals = 0;
  longint unsigned shared_full = 0;

  // Draw a value below a bound
  function automatic int unsigned below(int unsigned bound);
    return (bound == 0) ? 0 : $urandom_range(bound - 1, 0);
  endfunction

  // Draw new limits for every partition
  // The limits are drawn past the entry count now and then, so the sums saturate.
  task automatic draw_limits();
    for (int part = 0; part < Partitions; part++) begin
      part_cfg[part] = '0;
      part_cfg[part].reserved_entries = 7'(below(3) == 0 ? 0 : (below(8) == 0 ? below(Entries / 2) :
                                                                below(2 * Entries / Partitions)));
      part_cfg[part].max_entries = 7'(below(4) == 0 ? below(8) : below(Entries + 8));
      part_cfg[part].reserved_trackers = 6'(below(3) == 0 ? 0 : below(RequestTrackers / 2));
      part_cfg[part].max_trackers = 6'(below(RequestTrackers + 4));
      part_cfg[part].weight = 4'(below(16));
    end
  endtask

  // Draw the traffic mix of a phase
  task automatic draw_phase();
    core_percent = below(4) == 0 ? 100 : below(101);
    io_percent = below(4) == 0 ? 100 : below(101);
    bad_percent = below(3) == 0 ? 0 : below(10);
    free_percent = below(3) == 0 ? below(20) : below(101);
    retire_percent = below(101);
    hot_percent = below(101);
    hot_part = part_t'(below(Partitions));
    part_span = 1 + below(Partitions);
  endtask

  // Pick the partition of one request
  function automatic part_t pick_part();
    if (below(100) < hot_percent) begin
      return hot_part;
    end
    return part_t'((int'(hot_part) + below(part_span)) % Partitions);
  endfunction

  // Drive one cycle of stimulus
  task automatic drive();
    int unsigned pick;
    int unsigned held_any;
    core_req_valid = below(100) < core_percent;
    core_req = '0;
    core_req.opcode = kls_pkg::core_op_e'(below(8));
    if (below(100) >= bad_percent) begin
      core_req.opcode = (below(2) == 0) ? kls_pkg::CoreReadShared : kls_pkg::CoreWriteBack;
    end
    core_req.part = pick_part();
    core_req.addr = $urandom();
    core_req.txn_id = $urandom();
    core_req.core = $urandom();
    io_req_valid = below(100) < io_percent;
    io_req = '0;
    io_req.opcode = kls_pkg::io_op_e'(below(4));
    if (below(100) >= bad_percent) begin
      io_req.opcode = (below(2) == 0) ? kls_pkg::IoWrite : kls_pkg::IoRead;
    end
    io_req.source_part = pick_part();
    io_req.target_part = $urandom();
    io_req.target_core = $urandom();
    io_req.target_core_valid = $urandom();
    io_req.addr = $urandom();
    io_req.txn_id = $urandom();
    free_valid = below(100) < free_percent;
    free_tracker = $urandom();
    pool_available = $urandom();
    if (below(500) == 0) begin
      enable = !enable;
    end
    if (below(2000) == 0) begin
      init_done = !init_done;
    end

    // Retire only from a partition that holds a tracker
    retire_valid = 1'b0;
    retire_part  = '0;
    held_any     = 0;
    for (int part = 0; part < Partitions; part++) begin
      held_any += held[part];
    end
    if (held_any != 0 && below(100) < retire_percent) begin
      pick = below(held_any);
      for (int part = 0; part < Partitions; part++) begin
        if (!retire_valid && pick < held[part]) begin
          retire_valid = 1'b1;
          retire_part  = part_t'(part);
        end else if (!retire_valid) begin
          pick -= held[part];
        end
      end
    end
  endtask

  // Compare the two designs
  task automatic compare();
    if (core_ready_ref !== core_ready_new || io_ready_ref !== io_ready_new ||
        admit_valid_ref !== admit_valid_new || (admit_valid_ref && admit_ref !== admit_new) ||
        error_valid_ref !== error_valid_new || error_ref !== error_new ||
        u_ref.u_account.entry_reserved_q !== u_dut.u_account.entry_reserved_q ||
        u_ref.u_account.entry_shared_q !== u_dut.u_account.entry_shared_q ||
        u_ref.u_account.entry_shared_total_q !== u_dut.u_account.entry_shared_total_q ||
        u_ref.u_account.credit_q !== u_dut.u_account.credit_q) begin
      mismatches++;
      if (mismatches <= 10) begin
        $display("tb_ingress_lockstep: ERROR at cycle %0d: core ready %h/%h, I/O ready %h/%h",
                 cycle, core_ready_ref, core_ready_new, io_ready_ref, io_ready_new);
      end
    end
  endtask

  // Tally what this cycle exercised
  task automatic tally();
    logic [CountWidth-1:0] room;
    logic core_push;
    logic io_push;
    if (!rst_n) begin
      return;
    end
    core_push = core_req_valid && core_ready_ref[core_req.part];
    io_push   = io_req_valid && io_ready_ref[io_req.source_part];
    for (int part = 0; part < Partitions; part++) begin
      if (core_ready_ref[part] && io_ready_ref[part]) both_open++;
      else if (core_ready_ref[part]) core_only++;
      else if (io_ready_ref[part]) io_only++;
      else closed++;
    end
    if (core_push && io_push) begin
      two_arrivals++;
      if (core_req.part == io_req.source_part) begin
        same_part_arrivals++;
      end
    end
    room = u_ref.u_account.entry_shared_size_q;
    if (room != '0 && u_ref.u_account.entry_shared_total_q >= room) begin
      shared_full++;
    end
  endtask

  // Count the trackers each admission takes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int part = 0; part < Partitions; part++) begin
        held[part] <= 0;
      end
    end else begin
      for (int part = 0; part < Partitions; part++) begin
        held[part] <= held[part] + ((admit_valid_ref && admit_ref.part == part_t'(part)) ? 1 : 0) -
            ((retire_valid && retire_part == part_t'(part)) ? 1 : 0);
      end
    end
  end

  // Run random traffic in phases
  initial begin
    longint unsigned cycles;
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = DefaultCycles;
    end
    $display("tb_ingress_lockstep: %0d cycles of random traffic", cycles);
    enable = 1'b0;
    init_done = 1'b0;
    draw_limits();
    draw_phase();
    drive();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    enable = 1'b1;
    init_done = 1'b1;

    for (longint unsigned step = 0; step < cycles; step++) begin
      @(negedge clk);

      // Change the limits or the mix now and then
      if (step % PhaseCycles == 0) begin
        draw_phase();
      end
      if (below(3000) == 0) begin
        draw_limits();
        limit_changes++;
      end

      // Reset both designs now and then
      if (rst_n && below(20000) == 0) begin
        rst_n = 1'b0;
        resets++;
      end else if (!rst_n && below(3) == 0) begin
        rst_n = 1'b1;
      end

      drive();
      #1;
      compare();
      tally();
      if (step % 50_000 == 0) begin
        $display("tb_ingress_lockstep: cycle %0d, %0d mismatches", step, mismatches);
      end
    end

    $display("tb_ingress_lockstep: %0d mismatches, %0d resets, %0d limit changes", mismatches,
             resets, limit_changes);
    $display(
        "tb_ingress_lockstep: partition cycles both open %0d, core only %0d, I/O only %0d, closed %0d",
        both_open, core_only, io_only, closed);
    $display("tb_ingress_lockstep: two arrivals %0d, same partition %0d, shared entries full %0d",
             two_arrivals, same_part_arrivals, shared_full);

    // Fail when a case of interest never came up
    if (mismatches != 0 || resets == 0 || limit_changes == 0 || both_open == 0 ||
        core_only == 0 || io_only == 0 || closed == 0 || same_part_arrivals == 0 ||
        shared_full == 0) begin
      $error("tb_ingress_lockstep: FAIL");
    end else begin
      $display("tb_ingress_lockstep: PASS");
    end
    $finish;
  end

endmodule
