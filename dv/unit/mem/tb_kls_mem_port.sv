// Memory port testbench
`include "kls_types.svh"

module tb;

  import kls_llc_small_pkg::axi_aw_t;
  import kls_llc_small_pkg::axi_w_t;
  import kls_llc_small_pkg::axi_b_t;
  import kls_llc_small_pkg::axi_ar_t;
  import kls_llc_small_pkg::axi_r_t;

  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall;

  `KLS_SLICE_TYPES(Cfg)

  localparam int unsigned Trackers = Cfg.trackers;
  localparam int unsigned Entries = Cfg.wb_entries;
  localparam int unsigned Pending = Cfg.pending_writes;
  localparam int unsigned Beats = kls_pkg::BeatsPerLine;
  localparam int unsigned BeatWidth = kls_pkg::BeatWidth;
  localparam int unsigned OtherFloor = Cfg.wb_evict_reserved + Cfg.wb_delete_reserved;
  localparam int unsigned ReadTrackers = 40;
  localparam int unsigned CopyTrackers = Trackers - ReadTrackers;
  localparam int unsigned DoneLatency = 3;
  localparam int unsigned CompareLead = 3;
  localparam int unsigned WatchdogCycles = 200000;

  typedef enum int {
    EntryFree,
    EntryHeld,
    EntryQueued,
    EntryWriting
  } entry_state_e;

  // One planned writeback entry, from reservation to commit
  typedef struct packed {
    logic        evict;
    line_addr_t  addr;
    int          fill_delay;
    int          ack_delay;
    int          commit_delay;
    logic        hold;
    logic        write;
    int unsigned seed;
    poison_t     fill_poison;
    poison_t     ack_poison;
    poison_t     copy_poison;
  } plan_t;

  // Where the current data of an entry came from
  typedef enum int {
    SourceNone,
    SourceFill,
    SourceAck,
    SourceCopy
  } source_e;

  typedef struct packed {
    entry_state_e state;
    plan_t        plan;
    int           alloc_cycle;
    int           age;
    source_e      source;
    logic         ack_seen;
    logic         fill_done;
    logic         ack_done;
    logic         copy_staged;
    logic         copy_done;
    int           copy_tracker;
    int           copy_ready;
    int           last_event;
    int           commit_cycle;
  } entry_t;

  typedef struct packed {
    trk_t       tracker;
    line_addr_t addr;
    int         ready;
    int         beat;
  } read_job_t;

  typedef struct packed {
    int         due;
    logic [5:0] id;
    logic       error;
  } write_rsp_t;

  typedef struct packed {
    int   due;
    trk_t tracker;
    logic error;
  } done_t;

  typedef struct packed {
    int         due;
    trk_t       tracker;
    logic [1:0] index;
    beat_t      data;
    logic       poison;
  } beat_expect_t;

  typedef struct packed {
    logic [5:0] id;
    line_addr_t addr;
    logic       accepted;
    int         accept_cycle;
  } aw_record_t;

  typedef struct packed {
    int      due;
    trk_t    tracker;
    line_t   data;
    poison_t poison;
  } forward_expect_t;

  // DUT ports
  logic clk;
  logic rst_n;
  logic mem_rd_valid;
  trk_t mem_rd_trk;
  line_addr_t mem_rd_addr;
  logic mem_rd_fwd;
  logic fwd_valid;
  trk_t fwd_trk;
  line_t fwd_data;
  poison_t fwd_poison;
  logic fwd_done_valid;
  trk_t fwd_done_trk;
  logic mem_rd_done_valid;
  trk_t mem_rd_done_trk;
  logic mem_rd_done_error;
  logic rbeat_valid;
  trk_t rbeat_trk;
  logic [1:0] rbeat_index;
  beat_t rbeat_data;
  logic rbeat_poison;
  logic wb_avail_evict;
  logic wb_avail_other;
  logic wb_alloc_valid;
  logic wb_alloc_evict;
  line_addr_t wb_alloc_addr;
  wb_idx_t wb_alloc_idx;
  logic wb_fill_valid;
  wb_idx_t wb_fill_idx;
  line_t wb_fill_data;
  poison_t wb_fill_poison;
  logic wb_lb_valid;
  wb_idx_t wb_lb_idx;
  trk_t wb_lb_trk;
  trk_t lb_trk;
  line_t lb_data;
  poison_t lb_poison;
  logic wb_ack_valid;
  wb_idx_t wb_ack_idx;
  line_t wb_ack_data;
  poison_t wb_ack_poison;
  logic wb_commit_valid;
  wb_idx_t wb_commit_idx;
  logic wb_commit_write;
  logic wb_freed;
  line_addr_t cmp_addr;
  logic cmp_wb_hit;
  wb_idx_t cmp_wb_idx;
  pw_vec_t cmp_pw_vec;
  wb_idx_t wb_rd_idx;
  line_t wb_rd_data;
  poison_t wb_rd_poison;
  logic [Entries-1:0] wb_ack_seen;
  logic w_rd_valid;
  wb_idx_t w_rd_idx;
  logic w_rd_ready;
  logic w_beat_valid;
  beat_t w_beat_data;
  logic w_beat_poison;
  logic w_beat_last;
  logic w_beat_ready;
  logic pw_done_valid;
  pw_idx_t pw_done_idx;
  logic axi_aw_valid;
  axi_aw_t axi_aw;
  logic axi_aw_ready;
  logic axi_w_valid;
  axi_w_t axi_w;
  logic axi_w_ready;
  logic axi_b_valid;
  axi_b_t axi_b;
  logic axi_b_ready;
  logic axi_ar_valid;
  axi_ar_t axi_ar;
  logic axi_ar_ready;
  logic axi_r_valid;
  axi_r_t axi_r;
  logic axi_r_ready;
  logic error_valid;
  kls_pkg::err_e error;

  // Line buffer side driven by the testbench
  logic lb_wdata_valid;
  trk_t lb_wdata_trk;
  line_t lb_wdata;
  poison_t lb_wpoison;
  trk_t lb_pipe_trk;
  line_t lb_pipe_data;
  poison_t lb_pipe_poison;
  trk_t lb_out_trk;
  line_t lb_out_data;
  poison_t lb_out_poison;

  kls_mem_port #(
      .Cfg     (Cfg),
      .axi_aw_t(axi_aw_t),
      .axi_w_t (axi_w_t),
      .axi_b_t (axi_b_t),
      .axi_ar_t(axi_ar_t),
      .axi_r_t (axi_r_t)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .mem_rd_valid_i     (mem_rd_valid),
      .mem_rd_trk_i       (mem_rd_trk),
      .mem_rd_addr_i      (mem_rd_addr),
      .mem_rd_fwd_i       (mem_rd_fwd),
      .mem_rd_done_valid_o(mem_rd_done_valid),
      .mem_rd_done_trk_o  (mem_rd_done_trk),
      .mem_rd_done_error_o(mem_rd_done_error),
      .rbeat_valid_o      (rbeat_valid),
      .rbeat_trk_o        (rbeat_trk),
      .rbeat_index_o      (rbeat_index),
      .rbeat_data_o       (rbeat_data),
      .rbeat_poison_o     (rbeat_poison),
      .fwd_valid_o        (fwd_valid),
      .fwd_trk_o          (fwd_trk),
      .fwd_data_o         (fwd_data),
      .fwd_poison_o       (fwd_poison),
      .fwd_done_valid_o   (fwd_done_valid),
      .fwd_done_trk_o     (fwd_done_trk),
      .wb_avail_evict_o   (wb_avail_evict),
      .wb_avail_other_o   (wb_avail_other),
      .wb_alloc_valid_i   (wb_alloc_valid),
      .wb_alloc_evict_i   (wb_alloc_evict),
      .wb_alloc_addr_i    (wb_alloc_addr),
      .wb_alloc_idx_o     (wb_alloc_idx),
      .wb_fill_valid_i    (wb_fill_valid),
      .wb_fill_idx_i      (wb_fill_idx),
      .wb_lb_valid_i      (wb_lb_valid),
      .wb_lb_idx_i        (wb_lb_idx),
      .wb_ack_valid_i     (wb_ack_valid),
      .wb_ack_idx_i       (wb_ack_idx),
      .wb_ack_seen_o      (wb_ack_seen),
      .wb_commit_valid_i  (wb_commit_valid),
      .wb_commit_idx_i    (wb_commit_idx),
      .wb_commit_write_i  (wb_commit_write),
      .wb_freed_o         (wb_freed),
      .cmp_addr_i         (cmp_addr),
      .cmp_wb_hit_o       (cmp_wb_hit),
      .cmp_wb_idx_o       (cmp_wb_idx),
      .cmp_pw_vec_o       (cmp_pw_vec),
      .fwd_line_i         (wb_rd_data),
      .fwd_line_poison_i  (wb_rd_poison),
      .pw_done_valid_o    (pw_done_valid),
      .pw_done_idx_o      (pw_done_idx),
      .w_rd_valid_o       (w_rd_valid),
      .w_rd_idx_o         (w_rd_idx),
      .w_rd_ready_i       (w_rd_ready),
      .w_beat_valid_i     (w_beat_valid),
      .w_beat_data_i      (w_beat_data),
      .w_beat_poison_i    (w_beat_poison),
      .w_beat_last_i      (w_beat_last),
      .w_beat_ready_o     (w_beat_ready),
      .axi_aw_valid_o     (axi_aw_valid),
      .axi_aw_o           (axi_aw),
      .axi_aw_ready_i     (axi_aw_ready),
      .axi_w_valid_o      (axi_w_valid),
      .axi_w_o            (axi_w),
      .axi_w_ready_i      (axi_w_ready),
      .axi_b_valid_i      (axi_b_valid),
      .axi_b_i            (axi_b),
      .axi_b_ready_o      (axi_b_ready),
      .axi_ar_valid_o     (axi_ar_valid),
      .axi_ar_o           (axi_ar),
      .axi_ar_ready_i     (axi_ar_ready),
      .axi_r_valid_i      (axi_r_valid),
      .axi_r_i            (axi_r),
      .axi_r_ready_o      (axi_r_ready),
      .error_valid_o      (error_valid),
      .error_o            (error)
  );

  // Keep the entries' lines as the data buffer does
  // An ack line is written after a victim line or a copy of the same cycle, and a victim line
  // after the entry's ack is dropped.
  line_t   [Entries-1:0] buf_line_q;
  poison_t [Entries-1:0] buf_poison_q;

  assign lb_trk = wb_lb_trk;

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < Entries; entry++) begin
      if (wb_ack_valid && wb_ack_idx == wb_idx_t'(entry)) begin
        buf_line_q[entry]   <= wb_ack_data;
        buf_poison_q[entry] <= wb_ack_poison;
      end else if (wb_lb_valid && wb_lb_idx == wb_idx_t'(entry)) begin
        buf_line_q[entry]   <= lb_data;
        buf_poison_q[entry] <= lb_poison;
      end else if (wb_fill_valid && wb_fill_idx == wb_idx_t'(entry) && !wb_ack_seen[entry]) begin
        buf_line_q[entry]   <= wb_fill_data;
        buf_poison_q[entry] <= wb_fill_poison;
      end
    end
  end

  // Forward the line of the entry that the pipe names
  assign wb_rd_data   = buf_line_q[wb_rd_idx];
  assign wb_rd_poison = buf_poison_q[wb_rd_idx];

  // Read requested lines a cycle after the request, beat by beat
  // The reader takes two requests, and streams a line every four cycles.
  wb_idx_t w_requests   [$];
  int      w_request_age[$];
  logic    w_out_active;
  line_t   w_out_line;
  poison_t w_out_poison;
  int      w_out_beat;

  assign w_rd_ready    = w_requests.size() < 2;
  assign w_beat_valid  = w_out_active;
  assign w_beat_data   = w_out_line[w_out_beat*BeatWidth+:BeatWidth];
  assign w_beat_poison = w_out_poison[w_out_beat];
  assign w_beat_last   = w_out_beat == Beats - 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_requests.delete();
      w_request_age.delete();
      w_out_active <= 1'b0;
      w_out_beat   <= 0;
    end else begin
      foreach (w_request_age[index]) begin
        w_request_age[index]++;
      end
      if (w_beat_valid && w_beat_ready) begin
        w_out_beat <= w_beat_last ? 0 : w_out_beat + 1;
        if (w_beat_last) begin
          w_out_active <= 1'b0;
        end
      end
      if ((!w_out_active || (w_beat_valid && w_beat_ready && w_beat_last)) &&
          w_requests.size() != 0 && w_request_age[0] >= 1) begin
        w_out_active <= 1'b1;
        w_out_line   <= buf_line_q[w_requests[0]];
        w_out_poison <= buf_poison_q[w_requests[0]];
        void'(w_requests.pop_front());
        void'(w_request_age.pop_front());
      end
      if (w_rd_valid && w_rd_ready) begin
        w_requests.push_back(w_rd_idx);
        w_request_age.push_back(0);
      end
    end
  end

  kls_line_buf #(
      .Cfg(Cfg)
  ) u_line_buf (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rbeat_valid_i  (rbeat_valid),
      .rbeat_trk_i    (rbeat_trk),
      .rbeat_index_i  (rbeat_index),
      .rbeat_data_i   (rbeat_data),
      .rbeat_poison_i (rbeat_poison),
      .wdata_valid_i  (lb_wdata_valid),
      .wdata_trk_i    (lb_wdata_trk),
      .wdata_i        (lb_wdata),
      .wpoison_i      (lb_wpoison),
      .ack_valid_i    (1'b0),
      .ack_trk_i      ('0),
      .ack_data_i     ('0),
      .ack_poison_i   ('0),
      .iobeat_valid_i (1'b0),
      .iobeat_trk_i   ('0),
      .iobeat_index_i ('0),
      .iobeat_data_i  ('0),
      .iobeat_poison_i(1'b0),
      .ioline_valid_i (1'b0),
      .ioline_trk_i   ('0),
      .ioline_data_i  ('0),
      .ioline_poison_i('0),
      .fwd_valid_i    (fwd_valid),
      .fwd_trk_i      (fwd_trk),
      .fwd_data_i     (fwd_data),
      .fwd_poison_i   (fwd_poison),
      .pipe_trk_i     (lb_pipe_trk),
      .pipe_data_o    (lb_pipe_data),
      .pipe_poison_o  (lb_pipe_poison),
      .out_trk_i      (lb_out_trk),
      .out_data_o     (lb_out_data),
      .out_poison_o   (lb_out_poison),
      .wb_trk_i       (lb_trk),
      .wb_data_o      (lb_data),
      .wb_poison_o    (lb_poison),
      .io_trk_i       ('0),
      .io_data_o      (),
      .io_poison_o    ()
  );

  // Clock and watchdog
  int cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_kls_mem_port: watchdog expired after %0d cycles", cycle);
    end
  end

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

  function automatic logic chance(int unsigned percent);
    return random_below(100) < percent;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(random_below(32'(high - low + 1)));
  endfunction

  function automatic line_t random_line();
    line_t line;
    for (int unsigned part = 0; part < kls_pkg::LineWidth / 32; part++) begin
      line[part*32+:32] = random_word();
    end
    return line;
  endfunction

  function automatic line_addr_t random_addr();
    return line_addr_t'({random_word(), random_word()});
  endfunction

  // Flat memory
  line_t               memory_data  [line_addr_t];
  poison_t             memory_poison[line_addr_t];
  logic    [Beats-1:0] bad_read     [line_addr_t];
  logic                bad_write    [line_addr_t];

  // The untouched content of a line is a fixed function of its address.
  function automatic line_t initial_line(line_addr_t addr);
    line_t line;
    logic [63:0] value;
    value = {23'h5a5a5a, addr} ^ 64'h9e37_79b9_7f4a_7c15;
    for (int unsigned part = 0; part < kls_pkg::LineWidth / 64; part++) begin
      value ^= value << 13;
      value ^= value >> 7;
      value ^= value << 17;
      line[part*64+:64] = value;
    end
    return line;
  endfunction

  function automatic line_t memory_line(line_addr_t addr);
    if (memory_data.exists(addr)) begin
      return memory_data[addr];
    end
    return initial_line(addr);
  endfunction

  // Memory model settings
  int unsigned                 ar_ready_percent;
  int unsigned                 aw_ready_percent;
  int unsigned                 w_ready_percent;
  int                          read_latency_min;
  int                          read_latency_max;
  int                          write_latency_min;
  int                          write_latency_max;
  logic                        hold_b;
  logic                        hold_r;
  logic                        r_interleave;

  // Memory model state
  read_job_t                   read_jobs             [           $];
  write_rsp_t                  write_rsps            [           $];
  aw_record_t                  aw_records            [           $];
  beat_t                       w_beats               [           $];
  logic                        w_users               [           $];
  int                          w_bursts_done;
  aw_record_t                  pending_model         [     Pending];
  logic                        pending_valid         [     Pending];
  logic                        aw_shown;
  logic            [      5:0] b_id;
  logic                        b_error_now;
  read_job_t                   r_job;
  int                          r_job_index;
  line_t                       r_line;
  int                          b_index;

  // Pipe-side state
  plan_t                       evict_plans           [           $];
  plan_t                       other_plans           [           $];
  line_addr_t                  read_requests         [           $];
  line_addr_t                  forward_requests      [           $];
  logic                        read_forwarded        [ReadTrackers];
  forward_expect_t             forward_expect        [           $];
  done_t                       forward_done_expect   [           $];
  entry_t                      entries               [     Entries];
  logic                        read_busy             [ReadTrackers];
  line_addr_t                  read_addr             [ReadTrackers];
  line_t                       read_expect           [ReadTrackers];
  logic            [Beats-1:0] read_expect_poison    [ReadTrackers];
  logic                        copy_busy             [CopyTrackers];
  int                          write_order           [           $];
  int                          aw_order              [           $];
  done_t                       done_expect           [           $];
  beat_expect_t                beat_expect           [           $];
  int                          sequence_count;
  logic                        release_holds;
  logic                        release_write;
  logic                        expect_pw_done;
  logic                        forced_cmp_valid;
  line_addr_t                  forced_cmp_addr;
  pw_idx_t                     expect_pw_idx;

  // Counters
  int unsigned                 checks;
  int unsigned                 failed_checks;
  int unsigned                 failures;
  int unsigned                 frees_total;
  int unsigned                 freed_pulses;
  int unsigned                 write_errors_injected;
  int unsigned                 read_errors_injected;
  int unsigned                 write_errors_reported;
  int unsigned                 read_errors_reported;
  int unsigned                 errors_before         [           4];
  int unsigned                 aw_count;
  int unsigned                 w_beat_count;
  int unsigned                 ar_count;
  int unsigned                 reads_done;
  int unsigned                 writes_done;
  int unsigned                 cmp_hits_checked;
  int unsigned                 pw_hits_checked;
  int unsigned                 forwards_checked;
  int unsigned                 forwards_issued;
  int unsigned                 forwards_done;
  int unsigned                 forwards_writing;
  int unsigned                 forwards_pending;
  int unsigned                 forwards_as_reads;
  int unsigned                 multi_hits_checked;
  int unsigned                 max_pending;
  int unsigned                 pending_full_cycles;
  int unsigned                 ar_gap_max;
  int                          last_ar_cycle;
  logic                        ar_gap_armed;

  function automatic void fail(string message);
    failures++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (failures >= 20) begin
      $fatal(1, "tb_kls_mem_port: too many failures");
    end
  endfunction

  // Count one check and its outcome
  function automatic void check(logic ok, string message);
    checks++;
    if (!ok) begin
      failed_checks++;
      fail(message);
    end
  endfunction

  function automatic int free_entries();
    int count;
    count = 0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (entries[entry].state == EntryFree) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int pending_count();
    int count;
    count = 0;
    for (int index = 0; index < Pending; index++) begin
      if (pending_valid[index]) begin
        count++;
      end
    end
    return count;
  endfunction

  // A line is safe to read when no entry, plan or pending write holds it
  function automatic logic line_busy(line_addr_t addr);
    for (int entry = 0; entry < Entries; entry++) begin
      if (entries[entry].state != EntryFree && entries[entry].plan.addr == addr) begin
        return 1'b1;
      end
    end
    for (int index = 0; index < Pending; index++) begin
      if (pending_valid[index] && pending_model[index].addr == addr) begin
        return 1'b1;
      end
    end
    foreach (evict_plans[index]) begin
      if (evict_plans[index].addr == addr) begin
        return 1'b1;
      end
    end
    foreach (other_plans[index]) begin
      if (other_plans[index].addr == addr) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic idle_now();
    for (int entry = 0; entry < Entries; entry++) begin
      if (entries[entry].state != EntryFree) begin
        return 1'b0;
      end
    end
    for (int tracker = 0; tracker < ReadTrackers; tracker++) begin
      if (read_busy[tracker]) begin
        return 1'b0;
      end
    end
    return evict_plans.size() == 0 && other_plans.size() == 0 && read_requests.size() == 0 &&
        forward_requests.size() == 0 && forward_expect.size() == 0 &&
        forward_done_expect.size() == 0 && pending_count() == 0 && done_expect.size() == 0 && write_rsps.size() == 0 &&
        !error_valid && frees_total == freed_pulses;
  endfunction

  // Lines of a plan are drawn from its seed, so plans stay small
  function automatic line_t plan_line(plan_t plan, source_e source);
    line_t line;
    logic [63:0] value;
    value = {plan.seed, 32'(source)} ^ 64'hd1b5_4a32_d192_ed03;
    for (int unsigned part = 0; part < kls_pkg::LineWidth / 64; part++) begin
      value ^= value << 13;
      value ^= value >> 7;
      value ^= value << 17;
      line[part*64+:64] = value;
    end
    return line;
  endfunction

  function automatic poison_t plan_poison(plan_t plan, source_e source);
    case (source)
      SourceFill: return plan.fill_poison;
      SourceAck: return plan.ack_poison;
      SourceCopy: return plan.copy_poison;
      default: return '0;
    endcase
  endfunction

  function automatic line_t entry_line(int entry);
    return plan_line(entries[entry].plan, entries[entry].source);
  endfunction

  function automatic poison_t entry_poison(int entry);
    return plan_poison(entries[entry].plan, entries[entry].source);
  endfunction

  // Plan builders
  function automatic plan_t new_plan(logic evict, line_addr_t addr);
    plan_t plan;
    plan.evict        = evict;
    plan.addr         = addr;
    plan.fill_delay   = evict ? random_range(1, 3) : -1;
    plan.ack_delay    = -1;
    plan.commit_delay = random_range(0, 3);
    plan.hold         = 1'b0;
    plan.write        = 1'b1;
    plan.seed         = random_word();
    plan.fill_poison  = chance(10) ? poison_t'(random_below(16)) : '0;
    plan.ack_poison   = chance(10) ? poison_t'(random_below(16)) : '0;
    plan.copy_poison  = chance(10) ? poison_t'(random_below(16)) : '0;
    return plan;
  endfunction

  function automatic void push_plan(plan_t plan);
    if (plan.evict) begin
      evict_plans.push_back(plan);
    end else begin
      other_plans.push_back(plan);
    end
  endfunction

  // Expected compare result from the reference state
  function automatic void expected_compare(line_addr_t addr, output logic hit, output wb_idx_t idx,
                                           output pw_vec_t vec);
    int newest;
    int match_count;
    match_count = 0;
    hit = 1'b0;
    idx = '0;
    newest = -1;
    for (int entry = 0; entry < Entries; entry++) begin
      if (entries[entry].state != EntryFree && entries[entry].plan.addr == addr) begin
        hit = 1'b1;
        match_count++;
        if (newest < 0 || entries[entry].age > entries[newest].age) begin
          newest = entry;
        end
      end
    end
    if (newest >= 0) begin
      idx = wb_idx_t'(newest);
    end
    if (match_count > 1) begin
      multi_hits_checked++;
    end
    for (int index = 0; index < Pending; index++) begin
      vec[index] = pending_valid[index] && pending_model[index].addr == addr;
    end
  endfunction

  function automatic void clear_inputs();
    mem_rd_valid    = 1'b0;
    mem_rd_trk      = '0;
    mem_rd_addr     = '0;
    mem_rd_fwd      = 1'b0;
    wb_alloc_valid  = 1'b0;
    wb_alloc_evict  = 1'b0;
    wb_alloc_addr   = '0;
    wb_fill_valid   = 1'b0;
    wb_fill_idx     = '0;
    wb_fill_data    = '0;
    wb_fill_poison  = '0;
    wb_lb_valid     = 1'b0;
    wb_lb_idx       = '0;
    wb_lb_trk       = '0;
    wb_ack_valid    = 1'b0;
    wb_ack_idx      = '0;
    wb_ack_data     = '0;
    wb_ack_poison   = '0;
    wb_commit_valid = 1'b0;
    wb_commit_idx   = '0;
    wb_commit_write = 1'b0;
    lb_wdata_valid  = 1'b0;
    lb_wdata_trk    = '0;
    lb_wdata        = '0;
    lb_wpoison      = '0;
  endfunction

  // One clock cycle of the whole testbench
  task automatic step();
    logic            hit_expect;
    wb_idx_t         idx_expect;
    pw_vec_t         vec_expect;
    int              alloc_entry;
    int              fill_entry;
    int              ack_entry;
    int              copy_entry;
    int              stage_entry;
    int              commit_entry;
    int              read_tracker;
    int              forward_entry;
    int              free_now;
    logic            forward_now;
    forward_expect_t forward_item;
    logic            forward_done_now;
    done_t           forward_done_item;
    logic            done_now;
    done_t           done_item;
    logic            beat_now;
    beat_expect_t    beat_item;
    logic            ar_fire;
    logic            aw_fire;
    logic            w_fire;
    logic            r_fire;
    logic            b_fire;
    int              probe;

    @(negedge clk);
    cycle++;
    clear_inputs();

    // Check registered outputs against the reference state
    free_now = free_entries();
    check(wb_avail_evict == (free_now > 0) && wb_avail_other == (free_now > int'(OtherFloor)),
          $sformatf(
          "availability %b %b with %0d free entries", wb_avail_evict, wb_avail_other, free_now));
    check(pw_done_valid == expect_pw_done && (!expect_pw_done || pw_done_idx == expect_pw_idx),
          $sformatf(
          "pending-write done %b/%0d, expected %b/%0d",
          pw_done_valid,
          pw_done_idx,
          expect_pw_done,
          expect_pw_idx
          ));
    if (wb_freed) begin
      freed_pulses++;
    end
    check(freed_pulses <= frees_total && frees_total - freed_pulses <= 3, $sformatf(
          "%0d wake-ups for %0d freed entries", freed_pulses, frees_total));
    if (error_valid) begin
      if (error == kls_pkg::ErrAxiWrite) begin
        write_errors_reported++;
      end else if (error == kls_pkg::ErrAxiRead) begin
        read_errors_reported++;
      end else begin
        fail($sformatf("unexpected error code %0d", error));
      end
    end
    check(axi_r_ready && axi_b_ready, "RREADY or BREADY low");

    done_now = done_expect.size() != 0 && done_expect[0].due == cycle;
    if (done_now) begin
      done_item = done_expect.pop_front();
    end
    check(
        mem_rd_done_valid == done_now &&
          (!done_now || (mem_rd_done_trk == done_item.tracker &&
                         mem_rd_done_error == done_item.error)),
        $sformatf(
        "read done %b/%0d/%b, expected %b/%0d/%b",
        mem_rd_done_valid,
        mem_rd_done_trk,
        mem_rd_done_error,
        done_now,
        done_item.tracker,
        done_item.error
        ));

    beat_now = beat_expect.size() != 0 && beat_expect[0].due == cycle;
    if (beat_now) begin
      beat_item = beat_expect.pop_front();
    end
    check(
        rbeat_valid == beat_now &&
          (!beat_now || (rbeat_trk == beat_item.tracker && rbeat_index == beat_item.index &&
                         rbeat_data == beat_item.data && rbeat_poison == beat_item.poison)),
        $sformatf(
        "read beat %b tracker %0d index %0d, expected %b tracker %0d index %0d",
        rbeat_valid,
        rbeat_trk,
        rbeat_index,
        beat_now,
        beat_item.tracker,
        beat_item.index
        ));

    forward_now = forward_expect.size() != 0 && forward_expect[0].due == cycle;
    if (forward_now) begin
      forward_item = forward_expect.pop_front();
    end
    check(
        fwd_valid == forward_now &&
          (!forward_now || (fwd_trk == forward_item.tracker && fwd_data == forward_item.data &&
                            fwd_poison == forward_item.poison)),
        $sformatf(
        "forwarded line %b tracker %0d poison %b, expected %b tracker %0d poison %b",
        fwd_valid,
        fwd_trk,
        fwd_poison,
        forward_now,
        forward_item.tracker,
        forward_item.poison
        ));
    forward_done_now = forward_done_expect.size() != 0 && forward_done_expect[0].due == cycle;
    if (forward_done_now) begin
      forward_done_item = forward_done_expect.pop_front();
    end
    check(
        fwd_done_valid == forward_done_now &&
            (!forward_done_now || fwd_done_trk == forward_done_item.tracker),
        $sformatf(
        "forward done %b/%0d, expected %b/%0d",
        fwd_done_valid,
        fwd_done_trk,
        forward_done_now,
        forward_done_item.tracker
        ));

    // A newly presented write address must match the commit order and name a free ID
    if (axi_aw_valid && !aw_shown) begin
      check(
          axi_aw.len == 8'd3 && axi_aw.size == 3'd5 && axi_aw.burst == 2'b01 &&
            axi_aw.addr[6:0] == 7'd0,
          "AW burst fields");
      check(32'(axi_aw.id) < Pending && !pending_valid[axi_aw.id], $sformatf(
            "AW ID %0d already pending", axi_aw.id));
      for (int index = 0; index < Pending; index++) begin
        check(
            !(pending_valid[index] && pending_model[index].addr == axi_aw.addr[Cfg.addr_width-1:7]),
            $sformatf(
            "AW of line %h while pending write %0d holds it", axi_aw.addr[Cfg.addr_width-1:7], index
            ));
      end
      if (aw_order.size() == 0) begin
        fail($sformatf("AW of line %h with no committed write", axi_aw.addr[Cfg.addr_width-1:7]));
      end else begin
        probe = aw_order.pop_front();
        check(entries[probe].plan.addr == axi_aw.addr[Cfg.addr_width-1:7], $sformatf(
              "AW of line %h, expected entry %0d line %h",
              axi_aw.addr[Cfg.addr_width-1:7],
              probe,
              entries[probe].plan.addr
              ));
        entries[probe].state = EntryWriting;
      end
      pending_valid[axi_aw.id] = 1'b1;
      pending_model[axi_aw.id].id = axi_aw.id;
      pending_model[axi_aw.id].addr = axi_aw.addr[Cfg.addr_width-1:7];
      aw_records.push_back('{id: axi_aw.id, addr: axi_aw.addr[Cfg.addr_width-1:7],
                           accepted: 1'b0, accept_cycle: 0});
      aw_count++;
    end

    // Memory model: ready signals and responses
    axi_ar_ready = chance(ar_ready_percent);
    axi_aw_ready = chance(aw_ready_percent);
    axi_w_ready  = chance(w_ready_percent);
    axi_r_valid  = 1'b0;
    axi_r        = '0;
    r_job_index  = -1;
    probe        = 0;
    // Pick the ready burst with the fewest beats sent when interleaving, so bursts alternate
    foreach (read_jobs[index]) begin
      if (!hold_r && read_jobs[index].ready <= cycle) begin
        if (r_interleave) begin
          if (r_job_index < 0 || read_jobs[index].beat < read_jobs[r_job_index].beat) begin
            r_job_index = index;
          end
        end else begin
          probe++;
          if (random_below(32'(probe)) == 0) begin
            r_job_index = index;
          end
        end
      end
    end
    if (r_job_index >= 0) begin
      r_job = read_jobs[r_job_index];
      axi_r_valid = 1'b1;
      axi_r.id = kls_pkg::AxiIdWidth'(r_job.tracker);
      r_line = memory_line(r_job.addr);
      axi_r.data = r_line[r_job.beat*BeatWidth+:BeatWidth];
      axi_r.resp = (bad_read.exists(r_job.addr) && bad_read[r_job.addr][r_job.beat]) ? 2'b10 :
          2'b00;
      axi_r.last = (r_job.beat == Beats - 1);
    end
    axi_b_valid = 1'b0;
    axi_b = '0;
    b_index = -1;
    probe = 0;
    foreach (write_rsps[index]) begin
      if (write_rsps[index].due <= cycle) begin
        probe++;
        if (random_below(32'(probe)) == 0) begin
          b_index = index;
        end
      end
    end
    if (!hold_b && b_index >= 0) begin
      axi_b_valid = 1'b1;
      axi_b.id = write_rsps[b_index].id;
      axi_b.resp = write_rsps[b_index].error ? 2'b10 : 2'b00;
    end

    // Pipe side: reserve an entry
    alloc_entry = -1;
    if (evict_plans.size() != 0 && wb_avail_evict) begin
      alloc_entry = int'(wb_alloc_idx);
      wb_alloc_valid = 1'b1;
      wb_alloc_evict = 1'b1;
      wb_alloc_addr = evict_plans[0].addr;
    end else if (other_plans.size() != 0 && wb_avail_other) begin
      alloc_entry = int'(wb_alloc_idx);
      wb_alloc_valid = 1'b1;
      wb_alloc_evict = 1'b0;
      wb_alloc_addr = other_plans[0].addr;
    end

    // Pipe side: data into reserved entries, one of each kind per cycle
    fill_entry = -1;
    ack_entry = -1;
    copy_entry = -1;
    stage_entry = -1;
    commit_entry = -1;
    for (int entry = 0; entry < Entries; entry++) begin
      if (entries[entry].state == EntryHeld) begin
        if (fill_entry < 0 && !entries[entry].fill_done && entries[entry].plan.fill_delay >= 0 &&
            cycle >= entries[entry].alloc_cycle + entries[entry].plan.fill_delay) begin
          fill_entry = entry;
        end
        if (ack_entry < 0 && !entries[entry].ack_done && entries[entry].plan.ack_delay >= 0 &&
            cycle >= entries[entry].alloc_cycle + entries[entry].plan.ack_delay) begin
          ack_entry = entry;
        end
        if (!entries[entry].plan.evict) begin
          if (stage_entry < 0 && !entries[entry].copy_staged) begin
            for (int tracker = 0; tracker < CopyTrackers; tracker++) begin
              if (stage_entry < 0 && !copy_busy[tracker]) begin
                stage_entry = entry;
                entries[entry].copy_tracker = tracker;
              end
            end
          end
          if (copy_entry < 0 && entries[entry].copy_staged && !entries[entry].copy_done &&
              cycle >= entries[entry].copy_ready) begin
            copy_entry = entry;
          end
        end
      end
    end
    if (fill_entry >= 0) begin
      wb_fill_valid = 1'b1;
      wb_fill_idx = wb_idx_t'(fill_entry);
      wb_fill_data = plan_line(entries[fill_entry].plan, SourceFill);
      wb_fill_poison = entries[fill_entry].plan.fill_poison;
    end
    if (ack_entry >= 0) begin
      wb_ack_valid = 1'b1;
      wb_ack_idx = wb_idx_t'(ack_entry);
      wb_ack_data = plan_line(entries[ack_entry].plan, SourceAck);
      wb_ack_poison = entries[ack_entry].plan.ack_poison;
    end
    if (stage_entry >= 0) begin
      lb_wdata_valid = 1'b1;
      lb_wdata_trk = trk_t'(ReadTrackers + entries[stage_entry].copy_tracker);
      lb_wdata = plan_line(entries[stage_entry].plan, SourceCopy);
      lb_wpoison = entries[stage_entry].plan.copy_poison;
    end
    if (copy_entry >= 0) begin
      wb_lb_valid = 1'b1;
      wb_lb_idx   = wb_idx_t'(copy_entry);
      wb_lb_trk   = trk_t'(ReadTrackers + entries[copy_entry].copy_tracker);
    end

    // Pipe side: commit an entry whose data is complete
    for (int entry = 0; entry < Entries; entry++) begin
      if (commit_entry < 0 && entries[entry].state == EntryHeld &&
          (entries[entry].plan.fill_delay < 0 || entries[entry].fill_done ||
           entry == fill_entry) &&
          (entries[entry].plan.ack_delay < 0 || entries[entry].ack_done ||
           entry == ack_entry) &&
          (entries[entry].plan.evict || entries[entry].copy_done || entry == copy_entry) &&
          cycle >= entries[entry].last_event + entries[entry].plan.commit_delay &&
          (!entries[entry].plan.hold || release_holds)) begin
        commit_entry = entry;
      end
    end
    if (commit_entry >= 0) begin
      wb_commit_valid = 1'b1;
      wb_commit_idx = wb_idx_t'(commit_entry);
      wb_commit_write = entries[commit_entry].plan.hold ? release_write :
          entries[commit_entry].plan.write;
    end

    // Pipe side: issue a memory read
    read_tracker = -1;
    if (read_requests.size() != 0 && !line_busy(read_requests[0])) begin
      for (int tracker = 0; tracker < ReadTrackers; tracker++) begin
        if (read_tracker < 0 && !read_busy[tracker]) begin
          read_tracker = tracker;
        end
      end
    end else if (read_requests.size() > 1) begin
      read_requests.push_back(read_requests.pop_front());
    end
    if (read_tracker >= 0) begin
      mem_rd_valid = 1'b1;
      mem_rd_trk   = trk_t'(read_tracker);
      mem_rd_addr  = read_requests[0];
    end

    // Pipe side: forward a line from the newest entry that holds it
    // The pipe compares three cycles before it forwards and never forwards from a reserved entry,
    // so the compare must have seen the entry committed.
    forward_entry = -1;
    if (read_tracker < 0 && forward_requests.size() != 0) begin
      logic held;
      held = 1'b0;
      for (int entry = 0; entry < Entries; entry++) begin
        if (entries[entry].state != EntryFree &&
            entries[entry].plan.addr == forward_requests[0]) begin
          if (entries[entry].state == EntryHeld ||
              cycle <= entries[entry].commit_cycle + CompareLead) begin
            held = 1'b1;
          end else if (forward_entry < 0 || entries[entry].age > entries[forward_entry].age) begin
            forward_entry = entry;
          end
        end
      end
      foreach (evict_plans[index]) begin
        held |= evict_plans[index].addr == forward_requests[0];
      end
      foreach (other_plans[index]) begin
        held |= other_plans[index].addr == forward_requests[0];
      end
      if (held) begin
        forward_entry = -1;
      end else if (forward_entry < 0) begin
        forwards_as_reads++;
        read_requests.push_back(forward_requests.pop_front());
      end
    end
    if (forward_entry >= 0) begin
      for (int tracker = 0; tracker < ReadTrackers; tracker++) begin
        if (read_tracker < 0 && !read_busy[tracker]) begin
          read_tracker = tracker;
        end
      end
      if (read_tracker < 0) begin
        forward_entry = -1;
      end else begin
        mem_rd_valid = 1'b1;
        mem_rd_fwd   = 1'b1;
        mem_rd_trk   = trk_t'(read_tracker);
        mem_rd_addr  = forward_requests[0];
      end
    end

    // Pipe side: compare and forward probes
    case (random_below(
        3
    ))
      0: begin
        probe = int'(random_below(Entries));
        cmp_addr = entries[probe].plan.addr;
      end
      1: begin
        probe = int'(random_below(Pending));
        cmp_addr = pending_model[probe].addr;
      end
      default: cmp_addr = random_addr();
    endcase
    if (forced_cmp_valid) begin
      cmp_addr = forced_cmp_addr;
    end
    wb_rd_idx = wb_idx_t'(random_below(Entries));
    if (forward_entry >= 0) begin
      wb_rd_idx = wb_idx_t'(forward_entry);
    end
    if (done_now) begin
      lb_pipe_trk = done_item.tracker;
    end
    if (forward_done_now) begin
      lb_out_trk = forward_done_item.tracker;
    end

    // Check same-cycle outputs
    #1;
    expected_compare(cmp_addr, hit_expect, idx_expect, vec_expect);
    check(
        cmp_wb_hit == hit_expect && (!hit_expect || cmp_wb_idx == idx_expect) &&
          cmp_pw_vec == vec_expect,
        $sformatf(
        "compare of line %h: hit %b idx %0d pending %h, expected %b %0d %h",
        cmp_addr,
        cmp_wb_hit,
        cmp_wb_idx,
        cmp_pw_vec,
        hit_expect,
        idx_expect,
        vec_expect
        ));
    if (hit_expect) begin
      cmp_hits_checked++;
    end
    if (vec_expect != '0) begin
      pw_hits_checked++;
    end
    if (entries[wb_rd_idx].state != EntryFree && entries[wb_rd_idx].source != SourceNone) begin
      forwards_checked++;
      check(wb_rd_data == entry_line(int'(wb_rd_idx)) && wb_rd_poison == entry_poison(
            int'(wb_rd_idx)), $sformatf("entry %0d holds other data than its plan", wb_rd_idx));
    end
    if (done_now) begin
      probe = int'(done_item.tracker);
      check(lb_pipe_data == read_expect[probe] && lb_pipe_poison == read_expect_poison[probe],
            $sformatf(
            "line buffer of tracker %0d at read done: poison %b, expected %b",
            probe,
            lb_pipe_poison,
            read_expect_poison[probe]
            ));
      read_busy[probe] = 1'b0;
      reads_done++;
    end
    if (forward_done_now) begin
      probe = int'(forward_done_item.tracker);
      check(lb_out_data == read_expect[probe] && lb_out_poison == read_expect_poison[probe],
            $sformatf(
            "line buffer of tracker %0d at forward done: poison %b, expected %b",
            probe,
            lb_out_poison,
            read_expect_poison[probe]
            ));
      read_busy[probe] = 1'b0;
      read_forwarded[probe] = 1'b0;
      forwards_done++;
    end
    if (wb_alloc_valid) begin
      check(entries[alloc_entry].state == EntryFree, $sformatf(
            "reservation got entry %0d, which is in use", alloc_entry));
    end

    // Handshakes of this cycle
    ar_fire  = axi_ar_valid && axi_ar_ready;
    aw_fire  = axi_aw_valid && axi_aw_ready;
    w_fire   = axi_w_valid && axi_w_ready;
    r_fire   = axi_r_valid && axi_r_ready;
    b_fire   = axi_b_valid && axi_b_ready;

    aw_shown = axi_aw_valid && !aw_fire;
    if (aw_fire) begin
      foreach (aw_records[index]) begin
        if (!aw_records[index].accepted && aw_records[index].id == axi_aw.id) begin
          aw_records[index].accepted = 1'b1;
          aw_records[index].accept_cycle = cycle;
        end
      end
    end
    if (pending_count() > int'(max_pending)) begin
      max_pending = pending_count();
    end
    if (pending_count() == int'(Pending)) begin
      pending_full_cycles++;
    end

    // Write beats: pair the k-th burst with the k-th address and the k-th commit
    if (w_fire) begin
      w_beat_count++;
      check(axi_w.strb == '1, "WSTRB not all ones");
      w_beats.push_back(axi_w.data);
      w_users.push_back(axi_w.user);
      check(axi_w.last == (w_beats.size() == Beats), $sformatf(
            "WLAST %b on beat %0d", axi_w.last, w_beats.size()));
      if (w_beats.size() == Beats) begin
        line_t   line;
        poison_t poison;
        int      entry;
        for (int beat = 0; beat < Beats; beat++) begin
          line[beat*BeatWidth+:BeatWidth] = w_beats.pop_front();
          poison[beat] = w_users.pop_front();
        end
        if (write_order.size() == 0 || w_bursts_done >= aw_records.size()) begin
          fail("write burst with no committed write or no address");
        end else begin
          entry = write_order.pop_front();
          check(entries[entry].source != SourceNone && line == entry_line(entry
                ) && poison == entry_poison(entry), $sformatf(
                "written line of entry %0d (line %h) differs, poison %b expected %b",
                entry,
                entries[entry].plan.addr,
                poison,
                entry_poison(
                    entry
                )
                ));
          check(aw_records[w_bursts_done].addr == entries[entry].plan.addr,
                "write burst and address out of order");
          memory_data[entries[entry].plan.addr] = line;
          memory_poison[entries[entry].plan.addr] = poison;
          entries[entry].state = EntryFree;
          frees_total++;
          writes_done++;
          w_bursts_done++;
        end
      end
    end

    // Schedule B once both address and data of the oldest write are in
    while (aw_records.size() != 0 && w_bursts_done > 0 && aw_records[0].accepted) begin
      logic error_now;
      error_now = bad_write.exists(aw_records[0].addr);
      if (error_now) begin
        write_errors_injected++;
      end
      write_rsps.push_back('{due: cycle + random_range(write_latency_min, write_latency_max),
                           id: aw_records[0].id, error: error_now});
      void'(aw_records.pop_front());
      w_bursts_done--;
    end

    expect_pw_done = b_fire;
    if (b_fire) begin
      expect_pw_idx = pw_idx_t'(axi_b.id);
      check(pending_valid[axi_b.id], "B for an ID with no pending write");
      pending_valid[axi_b.id] = 1'b0;
      write_rsps.delete(b_index);
    end

    // Read addresses and beats
    if (ar_fire) begin
      check(
          axi_ar.len == 8'd3 && axi_ar.size == 3'd5 && axi_ar.burst == 2'b01 &&
            axi_ar.addr[6:0] == 7'd0,
          "AR burst fields");
      check(
          32'(axi_ar.id) < ReadTrackers && read_busy[axi_ar.id] && !read_forwarded[axi_ar.id] &&
            read_addr[axi_ar.id] == axi_ar.addr[Cfg.addr_width-1:7],
          $sformatf(
          "AR ID %0d line %h does not match a read", axi_ar.id, axi_ar.addr[Cfg.addr_width-1:7]));
      read_jobs.push_back('{tracker: trk_t'(axi_ar.id), addr: axi_ar.addr[Cfg.addr_width-1:7],
                          ready: cycle + random_range(read_latency_min, read_latency_max), beat: 0
                          });
      if (ar_gap_armed && cycle - last_ar_cycle - 1 > ar_gap_max) begin
        ar_gap_max = cycle - last_ar_cycle - 1;
      end
      ar_gap_armed  = 1'b1;
      last_ar_cycle = cycle;
      ar_count++;
    end
    if (r_fire) begin
      beat_expect.push_back('{due: cycle + 1, tracker: r_job.tracker, index: 2'(r_job.beat),
                            data: axi_r.data, poison: axi_r.resp != 2'b00});
      if (axi_r.last) begin
        done_expect.push_back('{due: cycle + DoneLatency, tracker: r_job.tracker,
                              error: bad_read.exists(r_job.addr) && bad_read[r_job.addr] != '0});
        if (bad_read.exists(r_job.addr) && bad_read[r_job.addr] != '0) begin
          read_errors_injected++;
        end
        read_jobs.delete(r_job_index);
      end else begin
        read_jobs[r_job_index].beat++;
      end
    end
    if (mem_rd_valid && !mem_rd_fwd) begin
      read_busy[read_tracker] = 1'b1;
      read_addr[read_tracker] = mem_rd_addr;
      read_expect[read_tracker] = memory_line(mem_rd_addr);
      read_expect_poison[read_tracker] = bad_read.exists(mem_rd_addr) ? bad_read[mem_rd_addr] : '0;
      void'(read_requests.pop_front());
    end
    if (mem_rd_fwd) begin
      read_busy[read_tracker] = 1'b1;
      read_forwarded[read_tracker] = 1'b1;
      read_addr[read_tracker] = mem_rd_addr;
      read_expect[read_tracker] = entry_line(forward_entry);
      read_expect_poison[read_tracker] = entry_poison(forward_entry);
      forward_expect.push_back('{due: cycle + 1, tracker: trk_t'(read_tracker),
                               data: entry_line(forward_entry),
                               poison: entry_poison(forward_entry)});
      forward_done_expect.push_back('{due: cycle + DoneLatency, tracker: trk_t'(read_tracker),
                                    error: 1'b0});
      forwards_issued++;
      if (entries[forward_entry].state == EntryWriting) begin
        forwards_writing++;
      end
      for (int index = 0; index < Pending; index++) begin
        if (pending_valid[index] && pending_model[index].addr == mem_rd_addr) begin
          forwards_pending++;
        end
      end
      void'(forward_requests.pop_front());
    end

    // Entry data in staged order: victim data, line copy, then ack data
    if (fill_entry >= 0) begin
      entries[fill_entry].fill_done  = 1'b1;
      entries[fill_entry].last_event = cycle;
      if (!entries[fill_entry].ack_seen && fill_entry != ack_entry) begin
        entries[fill_entry].source = SourceFill;
      end
    end
    if (copy_entry >= 0) begin
      entries[copy_entry].copy_done = 1'b1;
      entries[copy_entry].last_event = cycle;
      entries[copy_entry].source = SourceCopy;
      copy_busy[entries[copy_entry].copy_tracker] = 1'b0;
    end
    if (ack_entry >= 0) begin
      entries[ack_entry].ack_done = 1'b1;
      entries[ack_entry].ack_seen = 1'b1;
      entries[ack_entry].last_event = cycle;
      entries[ack_entry].source = SourceAck;
    end
    if (stage_entry >= 0) begin
      entries[stage_entry].copy_staged = 1'b1;
      entries[stage_entry].copy_ready = cycle + 2;
      copy_busy[entries[stage_entry].copy_tracker] = 1'b1;
    end
    if (commit_entry >= 0) begin
      entries[commit_entry].commit_cycle = cycle;
      if (wb_commit_write) begin
        entries[commit_entry].state = EntryQueued;
        write_order.push_back(commit_entry);
        aw_order.push_back(commit_entry);
      end else begin
        entries[commit_entry].state = EntryFree;
        frees_total++;
      end
    end
    if (wb_alloc_valid) begin
      entry_t fresh;
      fresh = '0;
      fresh.state = EntryHeld;
      fresh.plan = wb_alloc_evict ? evict_plans.pop_front() : other_plans.pop_front();
      fresh.alloc_cycle = cycle;
      fresh.age = ++sequence_count;
      fresh.last_event = cycle;
      entries[alloc_entry] = fresh;
    end
  endtask

  // Run the cycle engine from its own process, so the scenario only waits on it
  // A paused engine drives nothing and checks nothing, so the scenario can reset the port.
  event cycle_done;
  logic engine_paused;

  initial begin
    @(posedge rst_n);
    forever begin
      if (engine_paused) begin
        @(negedge clk);
      end else begin
        step();
      end
      ->cycle_done;
    end
  end

  task automatic run(int cycles);
    repeat (cycles) @(cycle_done);
  endtask

  task automatic drain(string phase, int limit);
    int waited;
    waited = 0;
    release_holds = 1'b1;
    while (!idle_now()) begin
      @(cycle_done);
      waited++;
      if (waited > limit) begin
        fail($sformatf("%s did not drain in %0d cycles", phase, limit));
        return;
      end
    end
    release_holds = 1'b0;
    run(4);
    $display("tb_kls_mem_port: %s drained at cycle %0d, %0d checks, %0d failed", phase, cycle,
             checks, failed_checks);
  endtask

  // Wait until the held memory has every read burst and B response due
  task automatic wait_memory_due(string phase, int reads, int writes, int limit);
    int waited;
    int due;
    waited = 0;
    forever begin
      due = 0;
      foreach (read_jobs[index]) begin
        if (read_jobs[index].ready <= cycle) begin
          due++;
        end
      end
      foreach (write_rsps[index]) begin
        if (write_rsps[index].due <= cycle) begin
          due++;
        end
      end
      if (due == reads + writes && read_jobs.size() == reads && write_rsps.size() == writes) begin
        return;
      end
      if (waited > limit) begin
        fail($sformatf(
             "%s: %0d of %0d responses due after %0d cycles", phase, due, reads + writes, limit));
        return;
      end
      @(cycle_done);
      waited++;
    end
  endtask

  // Offer an R beat with an error and a B response with an error on ID 0
  function automatic void offer_error_responses();
    axi_r_valid = 1'b1;
    axi_r       = '0;
    axi_r.resp  = 2'b10;
    axi_r.last  = 1'b1;
    axi_b_valid = 1'b1;
    axi_b       = '0;
    axi_b.resp  = 2'b10;
  endfunction

  // Check that no beat, read, B or error report came out of the port
  function automatic void check_nothing_taken(string phase);
    check(!rbeat_valid && !mem_rd_done_valid && !pw_done_valid && !error_valid, $sformatf(
          "%s: read beat %b, read done %b, pending-write done %b, error %b",
          phase,
          rbeat_valid,
          mem_rd_done_valid,
          pw_done_valid,
          error_valid
          ));
  endfunction

  // Hold reset for three cycles with error R and B offered, and check that none is taken
  task automatic hold_reset(string phase);
    offer_error_responses();
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      check(!axi_r_ready && !axi_b_ready, $sformatf("RREADY or BREADY high in %s", phase));
      check_nothing_taken(phase);
    end
    rst_n = 1'b1;
  endtask

  // Hold R and B with interleaved R bursts, count bus errors from here and queue failing bursts
  function automatic void hold_error_responses(int unsigned writes, int unsigned reads,
                                               logic [Beats-1:0] bad_beats);
    line_addr_t line;
    hold_b = 1'b1;
    hold_r = 1'b1;
    r_interleave = 1'b1;
    errors_before = '{
        write_errors_injected,
        read_errors_injected,
        write_errors_reported,
        read_errors_reported
    };
    for (int index = 0; index < writes; index++) begin
      line = random_addr();
      bad_write[line] = 1'b1;
      push_plan(new_plan(1'b1, line));
    end
    for (int index = 0; index < reads; index++) begin
      line = random_addr();
      bad_read[line] = bad_beats;
      read_requests.push_back(line);
    end
  endfunction

  // Release R, then B after a gap, and check that every injected error was reported
  task automatic release_error_responses(string phase, int gap, int limit, int unsigned writes,
                                         int unsigned reads);
    hold_r = 1'b0;
    run(gap);
    hold_b = 1'b0;
    drain(phase, limit);
    r_interleave = 1'b0;
    check(
        write_errors_injected - errors_before[0] == writes &&
          read_errors_injected - errors_before[1] == reads &&
          write_errors_reported - errors_before[2] == writes &&
          read_errors_reported - errors_before[3] == reads,
        $sformatf(
        "%0d write and %0d read errors reported, %0d and %0d injected",
        write_errors_reported - errors_before[2],
        read_errors_reported - errors_before[3],
        writes,
        reads
        ));
  endtask

  function automatic void set_memory(int unsigned ar_percent, int unsigned aw_percent,
                                     int unsigned w_percent, int read_min, int read_max,
                                     int write_min, int write_max);
    ar_ready_percent  = ar_percent;
    aw_ready_percent  = aw_percent;
    w_ready_percent   = w_percent;
    read_latency_min  = read_min;
    read_latency_max  = read_max;
    write_latency_min = write_min;
    write_latency_max = write_max;
  endfunction

  initial begin
    int unsigned seed;
    int unsigned baseline;
    int unsigned count;
    line_addr_t  line;
    plan_t       plan;

    // Take +seed=N, or else a number drawn from the simulator's own seed
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = $urandom;
    end
    rng_state = (seed == 0) ? 32'h1 : seed;
    $display("tb_kls_mem_port: seed %0d", seed);

    cycle = 0;
    checks = 0;
    failed_checks = 0;
    failures = 0;
    frees_total = 0;
    freed_pulses = 0;
    write_errors_injected = 0;
    read_errors_injected = 0;
    write_errors_reported = 0;
    read_errors_reported = 0;
    aw_count = 0;
    w_beat_count = 0;
    ar_count = 0;
    reads_done = 0;
    writes_done = 0;
    cmp_hits_checked = 0;
    pw_hits_checked = 0;
    forwards_checked = 0;
    forwards_issued = 0;
    forwards_done = 0;
    forwards_writing = 0;
    forwards_pending = 0;
    forwards_as_reads = 0;
    max_pending = 0;
    pending_full_cycles = 0;
    ar_gap_max = 0;
    last_ar_cycle = 0;
    ar_gap_armed = 1'b0;
    sequence_count = 0;
    w_bursts_done = 0;
    aw_shown = 1'b0;
    hold_b = 1'b0;
    release_holds = 1'b0;
    release_write = 1'b1;
    forced_cmp_valid = 1'b0;
    forced_cmp_addr = '0;
    multi_hits_checked = 0;
    expect_pw_done = 1'b0;
    expect_pw_idx = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      entries[entry] = '0;
      entries[entry].state = EntryFree;
    end
    for (int index = 0; index < Pending; index++) begin
      pending_valid[index] = 1'b0;
      pending_model[index] = '0;
    end
    for (int tracker = 0; tracker < ReadTrackers; tracker++) begin
      read_busy[tracker] = 1'b0;
      read_forwarded[tracker] = 1'b0;
    end
    for (int tracker = 0; tracker < CopyTrackers; tracker++) begin
      copy_busy[tracker] = 1'b0;
    end
    set_memory(100, 100, 100, 4, 12, 2, 8);
    clear_inputs();
    cmp_addr = '0;
    wb_rd_idx = '0;
    lb_pipe_trk = '0;
    lb_out_trk = '0;
    axi_ar_ready = 1'b0;
    axi_aw_ready = 1'b0;
    axi_w_ready = 1'b0;
    axi_r_valid = 1'b0;
    axi_r = '0;
    hold_r = 1'b0;
    r_interleave = 1'b0;
    engine_paused = 1'b0;

    // Keep RREADY and BREADY low in power-up reset, with R and B offered past its release
    $display("tb_kls_mem_port: power-up reset");
    hold_reset("power-up reset");

    // Reads with interleaved beats and random latency
    $display("tb_kls_mem_port: reads");
    set_memory(70, 100, 100, 5, 40, 2, 8);
    for (int index = 0; index < 300; index++) begin
      line = random_addr();
      if (chance(8)) begin
        bad_read[line] = 4'(1 << random_below(Beats)) | (chance(30) ? 4'b1000 : 4'b0000);
      end
      read_requests.push_back(line);
    end
    drain("reads", 20000);

    // Reads issue one per cycle when ARREADY stays high
    $display("tb_kls_mem_port: read issue rate");
    set_memory(100, 100, 100, 150, 150, 2, 8);
    baseline = ar_count;
    ar_gap_max = 0;
    ar_gap_armed = 1'b0;
    for (int index = 0; index < ReadTrackers; index++) begin
      read_requests.push_back(random_addr());
    end
    drain("read issue rate", 2000);
    check(ar_count - baseline == ReadTrackers && ar_gap_max == 0, $sformatf(
          "%0d reads issued with a largest gap of %0d cycles", ar_count - baseline, ar_gap_max));

    // Reservation classes: other uses stop at the reserve, evictions take the rest
    $display("tb_kls_mem_port: reservation classes");
    set_memory(100, 100, 100, 4, 12, 2, 8);
    for (int index = 0; index < 20; index++) begin
      plan = new_plan(1'b0, random_addr());
      plan.hold = 1'b1;
      push_plan(plan);
    end
    run(80);
    check(
        free_entries() == int'(OtherFloor) && other_plans.size() == 20 - (Entries - OtherFloor),
        $sformatf(
        "other uses took %0d entries, expected %0d", Entries - free_entries(), Entries - OtherFloor
        ));
    check(wb_avail_evict && !wb_avail_other, "availability at the eviction reserve");
    for (int index = 0; index < int'(OtherFloor) + 2; index++) begin
      plan = new_plan(1'b1, random_addr());
      plan.hold = 1'b1;
      push_plan(plan);
    end
    run(40);
    check(
        free_entries() == 0 && evict_plans.size() == 2, $sformatf(
        "evictions left %0d entries free and %0d plans waiting", free_entries(), evict_plans.size()
        ));
    check(!wb_avail_evict && !wb_avail_other, "availability with every entry in use");
    release_write = 1'b0;
    baseline = aw_count;
    drain("reservation classes", 4000);
    release_write = 1'b1;
    check(aw_count == baseline, $sformatf(
          "%0d writes for entries freed without a write", aw_count - baseline));

    // Ack data wins over array data in either order
    $display("tb_kls_mem_port: ack overwrite");
    set_memory(60, 60, 60, 4, 12, 2, 30);
    for (int index = 0; index < 200; index++) begin
      plan = new_plan(1'b1, random_addr());
      case (index % 5)
        0: plan.ack_delay = -1;
        1: plan.ack_delay = plan.fill_delay + random_range(1, 4);
        2: begin
          plan.ack_delay  = 1;
          plan.fill_delay = random_range(2, 6);
        end
        3: plan.ack_delay = plan.fill_delay;
        default: begin
          plan.ack_delay  = random_range(1, 3);
          plan.fill_delay = -1;
        end
      endcase
      push_plan(plan);
    end
    drain("ack overwrite", 20000);

    // Commit without a write: no bus traffic
    $display("tb_kls_mem_port: commit without write");
    baseline = aw_count;
    for (int index = 0; index < 40; index++) begin
      plan = new_plan(1'b1, random_addr());
      plan.write = 1'b0;
      if (chance(50)) begin
        plan.ack_delay = random_range(1, 5);
      end
      push_plan(plan);
    end
    drain("commit without write", 4000);
    check(aw_count == baseline, $sformatf(
          "%0d writes after commits without write", aw_count - baseline));

    // A full pending-write table stalls write addresses until B
    $display("tb_kls_mem_port: pending-write table full");
    set_memory(100, 100, 100, 4, 12, 2, 8);
    hold_b = 1'b1;
    for (int index = 0; index < int'(Pending) + 12; index++) begin
      push_plan(new_plan(1'b1, random_addr()));
    end
    run(600);
    check(pending_count() == int'(Pending), $sformatf(
          "%0d writes pending with B held", pending_count()));
    check(!axi_aw_valid && aw_order.size() != 0,
          "committed writes are not waiting behind the full table");
    baseline = aw_count;
    run(100);
    check(aw_count == baseline, "write address sent while the pending-write table was full");
    hold_b = 1'b0;
    drain("pending-write table full", 8000);

    // Bus write errors are reported
    $display("tb_kls_mem_port: write errors");
    baseline = write_errors_injected;
    for (int index = 0; index < 10; index++) begin
      line = random_addr();
      bad_write[line] = 1'b1;
      push_plan(new_plan(1'b1, line));
      push_plan(new_plan(1'b1, random_addr()));
    end
    drain("write errors", 4000);
    check(write_errors_injected - baseline == 10, "write errors were not all injected");

    // Report two failed bursts that end in consecutive cycles, the first beside an error B
    $display("tb_kls_mem_port: read errors beside a write error");
    set_memory(100, 100, 100, 4, 12, 2, 8);
    hold_error_responses(1, 2, 4'b0010);
    wait_memory_due("read errors beside a write error", 2, 1, 400);
    release_error_responses("read errors beside a write error", Beats * 2 - 2, 2000, 1, 2);

    // Report failed bursts that all end during a run of error B responses
    $display("tb_kls_mem_port: read errors during a run of write errors");
    hold_error_responses(20, 12, 4'b1000);
    wait_memory_due("read errors during write errors", 12, 20, 2000);
    release_error_responses("read errors during write errors", 30, 4000, 20, 12);

    // Two writes of one line: the second waits for the first B, compares see the newer entry
    $display("tb_kls_mem_port: one line written twice");
    line   = random_addr();
    hold_b = 1'b1;
    push_plan(new_plan(1'b1, line));
    run(20);
    check(pending_count() == 1, "first write of the line is not pending");
    plan = new_plan(1'b1, line);
    push_plan(plan);
    baseline = aw_count;
    run(60);
    check(aw_count == baseline, "second write of a line issued while the first is pending");
    hold_b = 1'b0;
    drain("one line written twice", 2000);
    check(memory_line(line) == plan_line(plan, SourceFill),
          "memory does not hold the second write");

    // Both entries of one line in the buffer: compares name the newer one
    $display("tb_kls_mem_port: one line in two entries");
    set_memory(100, 0, 0, 4, 12, 2, 8);
    for (int index = 0; index < 8; index++) begin
      line = random_addr();
      push_plan(new_plan(1'b1, line));
      run(12);
      push_plan(new_plan(1'b1, line));
      run(12);
      forced_cmp_valid = 1'b1;
      forced_cmp_addr  = line;
      run(4);
      forced_cmp_valid = 1'b0;
      set_memory(100, 100, 100, 4, 12, 2, 8);
      drain("one line in two entries", 2000);
      set_memory(100, 0, 0, 4, 12, 2, 8);
    end
    set_memory(100, 30, 30, 4, 12, 2, 8);
    for (int index = 0; index < 30; index++) begin
      line = random_addr();
      push_plan(new_plan(1'b1, line));
      push_plan(new_plan(1'b0, line));
    end
    drain("same-line pairs", 8000);

    // Reads forwarded from entries waiting for AW, in a W burst, and behind a pending write
    $display("tb_kls_mem_port: forwarding");
    baseline = forwards_issued;
    set_memory(100, 0, 0, 4, 12, 2, 8);
    for (int index = 0; index < 10; index++) begin
      line = random_addr();
      push_plan(new_plan(index % 3 != 0, line));
      forward_requests.push_back(line);
    end
    run(200);
    check(forwards_issued - baseline == 10, $sformatf(
          "%0d of 10 reads forwarded from entries waiting for AW", forwards_issued - baseline));
    set_memory(100, 100, 100, 4, 12, 2, 8);
    drain("forwarding before AW", 2000);
    baseline = forwards_writing;
    set_memory(100, 100, 15, 4, 12, 2, 8);
    for (int index = 0; index < 40; index++) begin
      line = random_addr();
      push_plan(new_plan(1'b1, line));
      run(random_range(6, 30));
      forward_requests.push_back(line);
    end
    drain("forwarding during W", 8000);
    check(forwards_writing > baseline, "no read was forwarded from an entry in its W burst");
    baseline = forwards_pending;
    for (int index = 0; index < 8; index++) begin
      hold_b = 1'b1;
      set_memory(100, 100, 100, 4, 12, 2, 8);
      line = random_addr();
      push_plan(new_plan(1'b1, line));
      run(20);
      set_memory(100, 0, 0, 4, 12, 2, 8);
      push_plan(new_plan(1'b1, line));
      run(10);
      forward_requests.push_back(line);
      run(10);
      hold_b = 1'b0;
      set_memory(100, 100, 100, 4, 12, 2, 8);
      drain("forwarding behind a pending write", 2000);
    end
    check(forwards_pending - baseline == 8, $sformatf(
          "%0d of 8 reads forwarded from the newer entry of a line with a pending write",
          forwards_pending - baseline
          ));

    // Streaming writes keep the write channel busy
    $display("tb_kls_mem_port: streaming writes");
    set_memory(100, 100, 100, 4, 12, 150, 150);
    for (int index = 0; index < 700; index++) begin
      plan = new_plan(1'b1, random_addr());
      plan.fill_delay = 1;
      plan.commit_delay = 0;
      push_plan(plan);
    end
    run(400);
    max_pending = 0;
    baseline = w_beat_count;
    run(2000);
    count = w_beat_count - baseline;
    $display("tb_kls_mem_port: %0d write beats in 2000 cycles, %0d writes pending at most", count,
             max_pending);
    check(count >= 1800, $sformatf("write channel busy %0d of 2000 cycles", count));
    drain("streaming writes", 8000);

    // Random mixed traffic
    $display("tb_kls_mem_port: random traffic");
    for (int round = 0; round < 6; round++) begin
      set_memory(random_range(20, 100), random_range(20, 100), random_range(20, 100), random_range(
                 1, 5), random_range(6, 80), random_range(1, 5), random_range(6, 200));
      for (int index = 0; index < 400; index++) begin
        case (random_below(
            4
        ))
          0: begin
            line = random_addr();
            if (chance(5)) begin
              bad_read[line] = 4'(random_below(15) + 1);
            end
            read_requests.push_back(line);
            if (chance(40)) begin
              plan = new_plan(1'b1, random_addr());
              push_plan(plan);
              forward_requests.push_back(plan.addr);
            end
          end
          1: begin
            plan = new_plan(1'b0, random_addr());
            plan.write = chance(90);
            push_plan(plan);
          end
          default: begin
            plan = new_plan(1'b1, random_addr());
            if (chance(40)) begin
              plan.ack_delay = random_range(1, 6);
            end
            if (chance(10)) begin
              plan.fill_delay = -1;
              plan.ack_delay  = random_range(1, 6);
            end
            plan.write = chance(85);
            if (chance(3)) begin
              bad_write[plan.addr] = 1'b1;
            end
            push_plan(plan);
          end
        endcase
      end
      drain($sformatf("random round %0d", round), 40000);
    end

    // Final accounting
    check(write_errors_reported == write_errors_injected, $sformatf(
          "%0d write errors reported, %0d injected", write_errors_reported, write_errors_injected));
    check(read_errors_reported == read_errors_injected, $sformatf(
          "%0d read errors reported, %0d injected", read_errors_reported, read_errors_injected));
    check(freed_pulses == frees_total, $sformatf(
          "%0d wake-ups for %0d freed entries", freed_pulses, frees_total));
    check(
        cmp_hits_checked > 1000 && pw_hits_checked > 1000 && forwards_checked > 1000 &&
          multi_hits_checked > 8,
        "too few compare or forwarding hits were checked");
    check(forwards_done == forwards_issued && forwards_issued > 200, $sformatf(
          "%0d of %0d forwarded reads done", forwards_done, forwards_issued));

    // Reset from the running state, with R and B offered until the first cycle after it
    $display("tb_kls_mem_port: reset while running");
    engine_paused = 1'b1;
    run(1);
    clear_inputs();
    axi_ar_ready = 1'b0;
    axi_aw_ready = 1'b0;
    axi_w_ready  = 1'b0;
    hold_reset("reset");
    @(negedge clk);
    axi_r_valid = 1'b0;
    axi_b_valid = 1'b0;
    check_nothing_taken("first cycle after reset");
    repeat (4) begin
      @(negedge clk);
      check(axi_r_ready && axi_b_ready, "RREADY or BREADY low after reset");
      check_nothing_taken("after reset");
    end
    $display("tb_kls_mem_port: %0d reads, %0d writes, %0d entries freed, %0d cycles", reads_done,
             writes_done, frees_total, cycle);
    $display(
        "tb_kls_mem_port: %0d entry hits (%0d of a line in two entries), %0d pending hits, %0d forwards checked",
        cmp_hits_checked, multi_hits_checked, pw_hits_checked, forwards_checked);
    $display(
        "tb_kls_mem_port: %0d reads forwarded (%0d during W, %0d beside a pending write), %0d sent to memory after the entry freed",
        forwards_issued, forwards_writing, forwards_pending, forwards_as_reads);
    $display("tb_kls_mem_port: errors injected %0d write, %0d read; %0d cycles with the table full",
             write_errors_injected, read_errors_injected, pending_full_cycles);
    $display("tb_kls_mem_port: %0d passed, %0d failed", checks - failed_checks, failed_checks);
    if (failures != 0) begin
      $fatal(1, "tb_kls_mem_port: FAILED");
    end
    $display("tb_kls_mem_port: PASSED");
    $finish;
  end

endmodule
