// Slice core testbench
`include "kls_types.svh"

module tb_core;

  localparam kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall;
  `KLS_SLICE_TYPES(Cfg)

  typedef kls_llc_small_pkg::core_wdata_t core_wdata_t;
  typedef kls_llc_small_pkg::event_t event_t;
  typedef kls_llc_small_pkg::part_cfg_t part_cfg_t;
  typedef kls_llc_small_pkg::admit_t admit_t;

  localparam int unsigned Cores = Cfg.cores;
  localparam int unsigned Trackers = Cfg.trackers;
  localparam int unsigned Ways = Cfg.ways;
  localparam int unsigned Sets = Cfg.sets;
  localparam int unsigned Partitions = Cfg.partitions;
  localparam int unsigned WbEntries = Cfg.wb_entries;
  localparam int unsigned PendingWrites = Cfg.pending_writes;
  localparam int unsigned SetWidth = kls_pkg::set_width(Cfg);
  localparam int unsigned WayWidth = kls_pkg::way_width(Cfg);
  localparam int unsigned HitSlots = 4;
  localparam int unsigned RspSlots = 4;
  localparam int unsigned SnoopSlots = 4;
  localparam int unsigned WbReserved = Cfg.wb_evict_reserved + Cfg.wb_delete_reserved;
  localparam longint unsigned Watchdog = 400_000;
  localparam longint unsigned StallLimit = 5_000;

  // Clock, reset, cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  // Follow the forwarding entry that S2 reads to S4
  always_ff @(posedge clk) begin
    buf_rd_idx_q <= {buf_rd_idx_q[0], buf_rd_idx};
  end

  assign wb_rd_idx = buf_rd_idx_q[1];

  // Report a failed check
  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors <= 20) begin
        $error("tb_core: cycle %0d: %s", cycle, message);
      end
    end
  endfunction

  // Random numbers, seeded from the simulator
  int unsigned rng_state = 32'h2545_f491;

  function automatic int unsigned random_word();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned random_below(int unsigned bound);
    return (bound == 0) ? 0 : random_word() % bound;
  endfunction

  function automatic bit chance(int unsigned percent);
    return random_below(100) < percent;
  endfunction

  function automatic line_t random_line();
    line_t value;
    for (int unsigned word = 0; word < kls_pkg::LineWidth / 32; word++) begin
      value[word*32+:32] = random_word();
    end
    return value;
  endfunction

  // Device under test
  part_cfg_t part_cfg[Partitions];
  logic [Partitions-1:0][15:0] occupancy;
  logic free_valid;
  trk_t free_tracker;
  logic admit_valid;
  admit_t admit;
  logic retire_valid;
  part_t retire_part;
  logic init_valid;
  set_t init_set;
  logic init_ready;

  // Maintenance port, idle in these cases
  logic maint_cmd_ready;
  logic maint_done_valid;
  logic [63:0] maint_done_data;
  logic maint_busy;
  logic suspect_ready;

  logic da_req;
  logic da_we;
  logic [SetWidth+WayWidth-1:0] da_row;
  line_t da_wdata;
  line_t da_rdata;
  logic da_corrected;
  poison_t da_uncorrectable;
  trk_t lb_pipe_trk;
  line_t lb_pipe_data;
  poison_t lb_pipe_poison;
  logic lb_wdata_valid;
  trk_t lb_wdata_trk;
  line_t lb_wdata;
  poison_t lb_wpoison;
  logic core_wdata_valid;
  core_wdata_t core_wdata;
  logic core_wdata_ready;
  logic mem_rd_valid;
  trk_t mem_rd_trk;
  line_addr_t mem_rd_addr;
  logic mem_rd_fwd;
  logic fwd_done_valid;
  trk_t fwd_done_trk;
  logic mem_rd_done_valid;
  trk_t mem_rd_done_trk;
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
  logic wb_commit_valid;
  wb_idx_t wb_commit_idx;
  logic wb_commit_write;
  logic wb_freed;
  logic [WbEntries-1:0] wb_free;
  line_addr_t cmp_addr;
  logic cmp_wb_hit;
  wb_idx_t cmp_wb_idx;
  pw_vec_t cmp_pw_vec;
  wb_idx_t wb_rd_idx;
  logic buf_rd_valid;
  wb_idx_t buf_rd_idx;
  wb_idx_t [1:0] buf_rd_idx_q;
  logic buf_rd_used;
  line_t fwd_line;
  poison_t fwd_line_poison;
  logic line_reserve;
  logic wb_lb_reserve;
  logic pw_done_valid;
  pw_idx_t pw_done_idx;
  logic snp_avail;
  logic snp_send_valid;
  kls_pkg::snp_op_e snp_send_op;
  line_addr_t snp_send_addr;
  core_vec_t snp_send_targets;
  logic snp_send_owner;
  trk_t snp_send_trk;
  logic snp_send_to_wb;
  wb_idx_t snp_send_wb_idx;
  logic acks_done_valid;
  trk_t acks_done_trk;
  logic acks_done_data;
  logic compack_valid;
  trk_t compack_trk;
  logic compack_data;
  trk_vec_t compack_expected;
  logic data_avail;
  logic rsp_avail;
  logic data_reserve;
  logic rsp_reserve;
  logic hit_valid;
  kls_pkg::core_data_e hit_resp;
  logic hit_no_alloc;
  core_t hit_core;
  txn_t hit_txn;
  trk_t hit_trk;
  line_t hit_data;
  poison_t hit_poison;
  logic rsp_valid;
  kls_pkg::core_rsp_e rsp_type;
  core_t rsp_core;
  txn_t rsp_txn;
  trk_t rsp_trk;
  logic pull_valid;
  core_t pull_core;
  txn_t pull_txn;
  trk_t pull_trk;
  logic pull_ready;
  logic miss_valid;
  kls_pkg::core_data_e miss_resp;
  logic miss_no_alloc;
  core_t miss_core;
  txn_t miss_txn;
  trk_t miss_trk;
  logic miss_ready;
  logic event_valid;
  event_t event_record;
  logic wdata_error_valid;
  kls_pkg::err_e wdata_error;
  logic ack_error_valid;
  kls_pkg::err_e ack_error;
  logic tag_error_valid;
  kls_pkg::err_e tag_error;
  way_t tag_error_way;
  logic data_error_valid;
  kls_pkg::err_e data_error;
  way_t data_error_way;
  set_t error_set;
  logic [Partitions-1:0][10:0] pool_used;
  part_vec_t pool_available;
  logic [1:0] snp_held;
  logic pool_error_valid;
  kls_pkg::err_e pool_error;
  set_t pool_error_set;
  way_t pool_error_way;

  kls_core #(
      .Cfg         (Cfg),
      .core_wdata_t(core_wdata_t),
      .event_t     (event_t),
      .part_cfg_t  (part_cfg_t),
      .admit_t     (admit_t)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .enable_i           (1'b1),
      .part_cfg_i         (part_cfg),
      .occupancy_o        (occupancy),
      .free_valid_o       (free_valid),
      .free_tracker_o     (free_tracker),
      .admit_valid_i      (admit_valid),
      .admit_i            (admit),
      .retire_valid_o     (retire_valid),
      .retire_part_o      (retire_part),
      .init_valid_i       (init_valid),
      .init_set_i         (init_set),
      .init_ready_o       (init_ready),
      .init_done_i        (rst_n && !init_active),
      .maint_cmd_valid_i  (1'b0),
      .maint_cmd_i        ('0),
      .maint_cmd_ready_o  (maint_cmd_ready),
      .maint_done_valid_o (maint_done_valid),
      .maint_done_data_o  (maint_done_data),
      .maint_busy_o       (maint_busy),
      .suspect_valid_i    (1'b0),
      .suspect_set_i      ('0),
      .suspect_way_i      ('0),
      .suspect_ready_o    (suspect_ready),
      .da_req_o           (da_req),
      .da_we_o            (da_we),
      .da_row_o           (da_row),
      .da_wdata_o         (da_wdata),
      .da_rdata_i         (da_rdata),
      .da_corrected_i     (da_corrected),
      .da_uncorrectable_i (da_uncorrectable),
      .lb_pipe_trk_o      (lb_pipe_trk),
      .lb_pipe_data_i     (lb_pipe_data),
      .lb_pipe_poison_i   (lb_pipe_poison),
      .lb_wdata_valid_o   (lb_wdata_valid),
      .lb_wdata_trk_o     (lb_wdata_trk),
      .lb_wdata_o         (lb_wdata),
      .lb_wpoison_o       (lb_wpoison),
      .lb_io_valid_o      (),
      .lb_io_trk_o        (),
      .lb_io_data_o       (),
      .lb_io_poison_o     (),
      .io_pull_open_o     (),
      .io_comp_open_o     (),
      .io_send_open_o     (),
      .io_wdata_open_o    (),
      .txn_o              (),
      .io_pull_mask_i     ('0),
      .io_comp_mask_i     ('0),
      .io_send_mask_i     ('0),
      .io_wdata_mask_i    ('0),
      .core_wdata_valid_i (core_wdata_valid),
      .core_wdata_i       (core_wdata),
      .core_wdata_ready_o (core_wdata_ready),
      .mem_rd_valid_o     (mem_rd_valid),
      .mem_rd_trk_o       (mem_rd_trk),
      .mem_rd_addr_o      (mem_rd_addr),
      .mem_rd_fwd_o       (mem_rd_fwd),
      .fwd_done_valid_i   (fwd_done_valid),
      .fwd_done_trk_i     (fwd_done_trk),
      .mem_rd_done_valid_i(mem_rd_done_valid),
      .mem_rd_done_trk_i  (mem_rd_done_trk),
      .mem_rd_done_error_i(1'b0),
      .wb_avail_evict_i   (wb_avail_evict),
      .wb_avail_other_i   (wb_avail_other),
      .wb_alloc_valid_o   (wb_alloc_valid),
      .wb_alloc_evict_o   (wb_alloc_evict),
      .wb_alloc_addr_o    (wb_alloc_addr),
      .wb_alloc_idx_i     (wb_alloc_idx),
      .wb_fill_valid_o    (wb_fill_valid),
      .wb_fill_idx_o      (wb_fill_idx),
      .wb_fill_data_o     (wb_fill_data),
      .wb_fill_poison_o   (wb_fill_poison),
      .wb_lb_valid_o      (wb_lb_valid),
      .wb_lb_idx_o        (wb_lb_idx),
      .wb_lb_trk_o        (wb_lb_trk),
      .wb_commit_valid_o  (wb_commit_valid),
      .wb_commit_idx_o    (wb_commit_idx),
      .wb_commit_write_o  (wb_commit_write),
      .wb_freed_i         (wb_freed),
      .wb_free_i          (wb_free),
      .cmp_addr_o         (cmp_addr),
      .cmp_wb_hit_i       (cmp_wb_hit),
      .cmp_wb_idx_i       (cmp_wb_idx),
      .cmp_pw_vec_i       (cmp_pw_vec),
      .buf_rd_valid_o     (buf_rd_valid),
      .buf_rd_idx_o       (buf_rd_idx),
      .buf_busy_i         ('0),
      .buf_rd_data_i      ('0),
      .buf_rd_poison_i    ('0),
      .buf_rd_used_o      (buf_rd_used),
      .fwd_line_o         (fwd_line),
      .fwd_line_poison_o  (fwd_line_poison),
      .line_avail_i       (1'b1),
      .line_avail2_i      (1'b1),
      .line_reserve_o     (line_reserve),
      .wb_lb_reserve_o    (wb_lb_reserve),
      .pw_done_valid_i    (pw_done_valid),
      .pw_done_idx_i      (pw_done_idx),
      .snp_avail_i        (snp_avail),
      .snp_send_valid_o   (snp_send_valid),
      .snp_send_op_o      (snp_send_op),
      .snp_send_addr_o    (snp_send_addr),
      .snp_send_targets_o (snp_send_targets),
      .snp_send_owner_o   (snp_send_owner),
      .snp_send_trk_o     (snp_send_trk),
      .snp_send_to_wb_o   (snp_send_to_wb),
      .snp_send_wb_idx_o  (snp_send_wb_idx),
      .acks_done_valid_i  (acks_done_valid),
      .acks_done_trk_i    (acks_done_trk),
      .acks_done_data_i   (acks_done_data),
      .compack_valid_i    (compack_valid),
      .compack_trk_i      (compack_trk),
      .compack_data_i     (compack_data),
      .compack_expected_o (compack_expected),
      .data_avail_i       (data_avail),
      .rsp_avail_i        (rsp_avail),
      .data_reserve_o     (data_reserve),
      .rsp_reserve_o      (rsp_reserve),
      .hit_valid_o        (hit_valid),
      .hit_resp_o         (hit_resp),
      .hit_no_alloc_o     (hit_no_alloc),
      .hit_core_o         (hit_core),
      .hit_txn_o          (hit_txn),
      .hit_trk_o          (hit_trk),
      .hit_data_o         (hit_data),
      .hit_poison_o       (hit_poison),
      .rsp_valid_o        (rsp_valid),
      .rsp_type_o         (rsp_type),
      .rsp_core_o         (rsp_core),
      .rsp_txn_o          (rsp_txn),
      .rsp_trk_o          (rsp_trk),
      .pull_valid_o       (pull_valid),
      .pull_core_o        (pull_core),
      .pull_txn_o         (pull_txn),
      .pull_trk_o         (pull_trk),
      .pull_ready_i       (pull_ready),
      .miss_valid_o       (miss_valid),
      .miss_resp_o        (miss_resp),
      .miss_no_alloc_o    (miss_no_alloc),
      .miss_core_o        (miss_core),
      .miss_txn_o         (miss_txn),
      .miss_trk_o         (miss_trk),
      .miss_ready_i       (miss_ready),
      .event_valid_o      (event_valid),
      .event_o            (event_record),
      .wdata_error_valid_o(wdata_error_valid),
      .wdata_error_o      (wdata_error),
      .ack_error_valid_o  (ack_error_valid),
      .ack_error_o        (ack_error),
      .tag_error_valid_o  (tag_error_valid),
      .tag_error_o        (tag_error),
      .tag_error_way_o    (tag_error_way),
      .data_error_valid_o (data_error_valid),
      .data_error_o       (data_error),
      .data_error_way_o   (data_error_way),
      .error_set_o        (error_set),
      .pool_error_valid_o (pool_error_valid),
      .pool_error_o       (pool_error),
      .pool_error_set_o   (pool_error_set),
      .pool_error_way_o   (pool_error_way),
      .pool_used_o        (pool_used),
      .pool_available_o   (pool_available),
      .snp_held_o         (snp_held)
  );

  // Knobs of the current test
  bit trace = 1'b0;
  bit skip_occupancy = 1'b0;
  bit expect_poison;
  int unsigned data_error_row;
  bit data_error_corrected;
  poison_t data_error_poison;
  int unsigned request_percent;
  int unsigned write_percent;
  int unsigned data_ready_percent;
  int unsigned rsp_ready_percent;
  int unsigned snoop_ready_percent;
  int unsigned ack_delay_max;
  int unsigned mem_interval;
  int unsigned write_delay_max;
  bit hold_writes;
  int unsigned forwards_seen;
  int unsigned serial_next;
  longint unsigned last_read_due;
  longint unsigned first_read;
  longint unsigned last_line_read;
  int unsigned lines_read;
  int unsigned mem_latency_min;
  int unsigned mem_latency_max;
  bit block_data;
  bit block_rsp;
  bit block_snoop;
  bit block_wb;
  bit hold_wdata;
  bit hold_compack[Cores];
  bit wrong_compack[Cores];
  bit traffic_on;
  line_addr_t pool[$];
  way_mask_t deleted_ways;

  // Flat memories: the reference holds the latest value of every line
  line_t reference[line_addr_t];
  line_t memory[line_addr_t];

  function automatic line_t initial_line(line_addr_t addr);
    line_t value;
    for (int unsigned word = 0; word < kls_pkg::LineWidth / 32; word++) begin
      value[word*32+:32] = addr[31:0] * 32'h9e37_79b9 + word * 32'h0101_0101;
    end
    return value;
  endfunction

  function automatic line_t reference_line(line_addr_t addr);
    return reference.exists(addr) ? reference[addr] : initial_line(addr);
  endfunction

  function automatic line_t memory_line(line_addr_t addr);
    return memory.exists(addr) ? memory[addr] : initial_line(addr);
  endfunction

  // Private caches of the cores
  typedef enum int unsigned {
    StInvalid,
    StShared,
    StExclusive,
    StModified
  } cache_state_e;

  typedef logic [kls_pkg::core_width(Cfg)+kls_pkg::line_addr_width(Cfg)-1:0] core_line_t;

  cache_state_e cache_state[core_line_t];
  line_t cache_data[core_line_t];
  kls_pkg::req_op_e pending[core_line_t];
  line_t wb_buffer[core_line_t];
  bit wb_pulled[core_line_t];
  bit wb_given[core_line_t];
  txn_t next_txn[Cores];

  function automatic core_line_t key(core_t core, line_addr_t addr);
    return {core, addr};
  endfunction

  function automatic cache_state_e state_of(core_t core, line_addr_t addr);
    return cache_state.exists(key(core, addr)) ? cache_state[key(core, addr)] : StInvalid;
  endfunction

  // Requests waiting for admission
  typedef struct packed {
    kls_pkg::req_op_e op;
    line_addr_t addr;
    core_t core;
    txn_t txn;
    longint unsigned not_before;
  } request_t;

  request_t requests[$];

  // Trackers as seen at admission
  typedef struct packed {
    bit busy;
    core_t core;
    line_addr_t addr;
    kls_pkg::req_op_e op;
    txn_t txn;
    longint unsigned admitted;
  } tracker_info_t;

  tracker_info_t trackers[Trackers];
  int unsigned admitted_count;
  int unsigned retired_count;
  longint unsigned last_progress;

  // Messages toward the cores
  typedef enum int unsigned {
    MsgData,
    MsgComp,
    MsgWbComp,
    MsgPull,
    MsgSnoop
  } message_e;

  typedef struct packed {
    longint unsigned due;
    message_e kind;
    kls_pkg::core_data_e resp;
    bit no_alloc;
    txn_t txn;
    trk_t trk;
    line_t data;
    poison_t poison;
    kls_pkg::snp_op_e snoop_op;
    line_addr_t addr;
  } message_t;

  message_t inbox[Cores][$];
  trk_t held_acks[$];
  int unsigned comp_seen;
  int unsigned poisoned_seen;

  // Acks from the cores
  typedef struct packed {
    longint unsigned due;
    core_t core;
    trk_t trk;
    bit compack;
    bit data;
    line_t line;
  } ack_t;

  ack_t acks[$];

  typedef struct packed {
    trk_t  trk;
    line_t data;
  } wdata_msg_t;

  wdata_msg_t wdata_queue[$];

  // Line buffers, written two cycles before the data is visible
  typedef struct packed {
    trk_t trk;
    line_t data;
    poison_t poison;
  } lb_write_t;

  line_t lb_data[Trackers];
  poison_t lb_poison[Trackers];
  lb_write_t lb_stage[$];
  lb_write_t lb_now[$];

  // Data array
  line_t data_array[int unsigned];
  line_t da_read_q;
  bit da_error_q;

  // Memory port: writeback entries, pending writes, reads
  typedef struct packed {
    bit busy;
    bit committed;
    bit evict;
    bit acked;
    int unsigned serial;
    line_addr_t addr;
    line_addr_t data_addr;
    line_t data;
  } wb_entry_t;

  typedef struct packed {
    bit busy;
    line_addr_t addr;
    longint unsigned due;
  } pending_write_t;

  typedef struct packed {
    longint unsigned due;
    trk_t trk;
    line_addr_t addr;
  } read_t;

  typedef struct packed {
    longint unsigned due;
    trk_t trk;
    bit data;
  } notice_t;

  typedef struct packed {
    longint unsigned due;
    int unsigned index;
  } write_t;

  wb_entry_t wb_entries[WbEntries];
  pending_write_t pending_writes[PendingWrites];
  read_t reads[$];
  notice_t read_done[$];
  notice_t forward_done[$];
  write_t writes[$];
  int unsigned pw_done_queue[$];
  bit wb_freed_next;
  int unsigned memory_writes;

  // Directory: snoops and acks
  typedef struct packed {
    bit busy;
    core_vec_t targets;
    core_vec_t acked;
    bit to_wb;
    wb_idx_t wb_idx;
    bit data;
    kls_pkg::snp_op_e op;
    line_addr_t addr;
  } snoop_t;

  snoop_t snoops[Trackers];
  core_vec_t snoop_targets_of[line_addr_t];
  trk_t snoop_fifo[$];
  notice_t acks_done_queue[$];
  notice_t compack_queue[$];
  int unsigned snoops_sent;

  // Response output
  typedef struct packed {
    trk_t trk;
    core_t core;
    txn_t txn;
    line_addr_t addr;
    kls_pkg::core_data_e resp;
    line_t data;
    poison_t poison;
  } hit_t;

  typedef struct packed {
    trk_t trk;
    core_t core;
    txn_t txn;
    line_addr_t addr;
    kls_pkg::core_rsp_e rsp;
  } rsp_t;

  hit_t hit_queue[$];
  rsp_t rsp_queue[$];
  int unsigned data_used;
  int unsigned rsp_used;
  bit out_ready;
  bit miss_turn;
  bit rsp_out_ready;

  // Tag state rebuilt from the event port
  tag_entry_t event_tags[int unsigned];
  bit looked_up[Trackers];
  int unsigned events_seen;
  int unsigned no_alloc_events;
  int unsigned hits_seen;
  int unsigned allocs_seen;
  int unsigned no_allocs_seen;
  int unsigned data_responses;
  int unsigned max_hit_latency;
  longint unsigned hit_latency_sum;
  int unsigned hit_latency_count;
  int unsigned errors_expected;
  int unsigned errors_seen;

  typedef struct packed {
    kls_pkg::err_e code;
    set_t set;
    way_t way;
  } error_record_t;

  error_record_t error_log[$];

  // Initialization sweep
  bit init_active;
  int unsigned init_next;

  // Deliver a message to a core after a delay
  function automatic void deliver(core_t core, message_t message, int unsigned delay_max);
    message.due = cycle + 1 + random_below(delay_max + 1);
    inbox[core].push_back(message);
  endfunction

  // Stage a line-buffer write
  function automatic void lb_write(trk_t trk, line_t data, poison_t poison);
    lb_write_t write;
    write.trk = trk;
    write.data = data;
    write.poison = poison;
    lb_now.push_back(write);
  endfunction

  // Send a request from a core, with the private cache bookkeeping of the request
  function automatic void send_request(core_t core, kls_pkg::req_op_e op, line_addr_t addr,
                                       longint unsigned not_before);
    request_t   request;
    core_line_t line_key;
    line_key = key(core, addr);
    pending[line_key] = op;
    if (op == kls_pkg::ReqWriteBack) begin
      wb_buffer[line_key] = cache_data[line_key];
      cache_state.delete(line_key);
    end else if (op == kls_pkg::ReqEvict) begin
      cache_state.delete(line_key);
    end
    request.op = op;
    request.addr = addr;
    request.core = core;
    request.txn = next_txn[core];
    request.not_before = not_before;
    next_txn[core]++;
    requests.push_back(request);
  endfunction

  // Write new data into a line a core holds exclusively
  function automatic void core_write(core_t core, line_addr_t addr);
    core_line_t line_key;
    line_t value;
    line_key = key(core, addr);
    check(state_of(core, addr) inside {StExclusive, StModified}, $sformatf(
          "core %0d writes line %h it does not own", core, addr));
    value = random_line();
    cache_data[line_key] = value;
    cache_state[line_key] = StModified;
    reference[addr] = value;
  endfunction

  // Queue an ack toward the directory
  function automatic void send_ack(core_t core, trk_t trk, bit compack, bit data, line_t line,
                                   int unsigned delay_max);
    ack_t ack;
    ack.due = cycle + 1 + random_below(delay_max + 1);
    ack.core = core;
    ack.trk = trk;
    ack.compack = compack;
    ack.data = data;
    ack.line = line;
    acks.push_back(ack);
  endfunction

  // Handle one message at a core
  function automatic void core_receive(core_t core, message_t message);
    line_addr_t addr;
    core_line_t line_key;
    addr = message.addr;
    line_key = key(core, addr);
    case (message.kind)
      MsgData: begin
        check(pending.exists(line_key), $sformatf(
              "core %0d data for line %h not requested", core, addr));
        check(message.data == reference_line(addr), $sformatf(
              "core %0d line %h: data differs from the reference", core, addr));
        check(expect_poison || message.poison == '0, $sformatf(
              "core %0d line %h arrives poisoned", core, addr));
        if (message.poison != '0) begin
          poisoned_seen++;
        end
        data_responses++;
        pending.delete(line_key);
        if (message.no_alloc) begin
          no_allocs_seen++;
          if (message.resp == kls_pkg::DataUnique && wrong_compack[core]) begin
            // Drop the write and answer with a plain CompAck
            wrong_compack[core] = 1'b0;
            send_ack(core, message.trk, 1'b1, 1'b0, '0, ack_delay_max);
          end else if (message.resp == kls_pkg::DataUnique) begin
            line_t value;
            value = message.data;
            if (chance(50)) begin
              value = random_line();
              reference[addr] = value;
            end
            send_ack(core, message.trk, 1'b1, 1'b1, value, hold_compack[core] ? 0 : ack_delay_max);
          end else begin
            send_ack(core, message.trk, 1'b1, wrong_compack[core], random_line(), ack_delay_max);
            wrong_compack[core] = 1'b0;
          end
          cache_state.delete(line_key);
        end else begin
          cache_data[line_key] = message.data;
          case (message.resp)
            kls_pkg::DataShared: cache_state[line_key] = StShared;
            default: cache_state[line_key] = StExclusive;
          endcase
          if (wrong_compack[core]) begin
            // Answer with CompAckData whose data the slice must drop
            wrong_compack[core] = 1'b0;
            send_ack(core, message.trk, 1'b1, 1'b1, random_line(), ack_delay_max);
          end else if (!hold_compack[core]) begin
            send_ack(core, message.trk, 1'b1, 1'b0, '0, ack_delay_max);
          end else begin
            held_acks.push_back(message.trk);
          end
        end
      end
      MsgComp: begin
        check(pending.exists(line_key) && pending[line_key] == kls_pkg::ReqCleanUnique, $sformatf(
              "core %0d completion for line %h not requested", core, addr));
        check(state_of(core, addr) inside {StShared, StExclusive, StModified}, $sformatf(
              "core %0d upgrade completes on line %h it does not hold", core, addr));
        // A shared copy named in a pool vector becomes exclusive
        if (state_of(core, addr) == StShared) begin
          cache_state[line_key] = StExclusive;
        end
        pending.delete(line_key);
        comp_seen++;
        if (wrong_compack[core]) begin
          wrong_compack[core] = 1'b0;
          send_ack(core, message.trk, 1'b1, 1'b1, random_line(), ack_delay_max);
        end else if (!hold_compack[core]) begin
          send_ack(core, message.trk, 1'b1, 1'b0, '0, ack_delay_max);
        end else begin
          held_acks.push_back(message.trk);
        end
      end
      MsgWbComp: begin
        check(pending.exists(line_key
              ) && pending[line_key] inside {kls_pkg::ReqWriteBack, kls_pkg::ReqEvict}, $sformatf(
              "core %0d WriteBack completion for line %h not requested", core, addr));
        check(pending[line_key] == kls_pkg::ReqEvict || wb_pulled.exists(line_key), $sformatf(
              "core %0d WriteBack of line %h completes before its pull", core, addr));
        pending.delete(line_key);
        wb_buffer.delete(line_key);
        wb_pulled.delete(line_key);
        wb_given.delete(line_key);
      end
      MsgPull: begin
        wdata_msg_t wdata;
        // Answer with the WriteBack data, even if a snoop took it, and drop the line
        check(wb_buffer.exists(line_key) && !wb_pulled.exists(line_key), $sformatf(
              "core %0d pull for line %h without WriteBack data", core, addr));
        wdata.trk  = message.trk;
        wdata.data = wb_buffer.exists(line_key) ? wb_buffer[line_key] : '0;
        wdata_queue.push_back(wdata);
        wb_pulled[line_key] = 1'b1;
      end
      default: begin
        cache_state_e state;
        bit dirty;
        line_t value;
        state = state_of(core, addr);
        // A WriteBack waiting for its pull gives its data to the first snoop only. Once the pull
        // is answered the core holds nothing, so a snoop that comes later finds no data.
        dirty = state == StModified || (wb_buffer.exists(line_key) && !wb_given.exists(line_key) &&
                                        !wb_pulled.exists(line_key));
        value = wb_buffer.exists(line_key) ?
            wb_buffer[line_key] : (cache_data.exists(line_key) ? cache_data[line_key] : '0);
        if (wb_buffer.exists(line_key)) begin
          wb_given[line_key] = 1'b1;
        end
        if (message.snoop_op == kls_pkg::SnpShared) begin
          if (state inside {StExclusive, StModified}) begin
            cache_state[line_key] = StShared;
          end
        end else begin
          cache_state.delete(line_key);
        end
        send_ack(core, message.trk, 1'b0, dirty, value, ack_delay_max);
      end
    endcase
  endfunction

  // Start random requests and writes
  function automatic void core_traffic(core_t core);
    line_addr_t   addr;
    core_line_t   line_key;
    cache_state_e state;
    if (!chance(
            request_percent
        ) || pool.size() == 0 || requests.size() >= Cfg.ingress_entries) begin
      return;
    end
    addr = pool[random_below(pool.size())];
    line_key = key(core, addr);
    if (pending.exists(line_key) || wb_buffer.exists(line_key)) begin
      return;
    end
    state = state_of(core, addr);
    case (state)
      StInvalid:
      send_request(core, chance(60) ? kls_pkg::ReqReadShared : kls_pkg::ReqReadUnique, addr, 0);
      StShared: begin
        if (chance(40)) begin
          send_request(core, kls_pkg::ReqCleanUnique, addr, 0);
        end else if (chance(50)) begin
          send_request(core, kls_pkg::ReqEvict, addr, 0);
        end
      end
      StExclusive: begin
        if (chance(write_percent)) begin
          core_write(core, addr);
        end else if (chance(30)) begin
          send_request(core, kls_pkg::ReqEvict, addr, 0);
        end else if (chance(30)) begin
          send_request(core, kls_pkg::ReqCleanUnique, addr, 0);
        end
      end
      default: begin
        if (chance(write_percent)) begin
          core_write(core, addr);
        end else begin
          send_request(core, kls_pkg::ReqWriteBack, addr, 0);
        end
      end
    endcase
  endfunction

  // Entries named by an EvDeleted
  bit deleted_seen[int unsigned];

  // Record a tag write from the event port
  function automatic void take_event(event_t record);
    int unsigned row;
    tag_entry_t  entry;
    tag_entry_t  old;
    line_addr_t  old_line;
    bit          found;
    row = record.set * Ways + record.way;

    // Check a read served without allocation, which changes no tag entry
    if (record.kind == kls_pkg::EvNoAlloc) begin
      tracker_info_t owner;
      bit known;
      bit read;
      owner = trackers[record.tracker];
      known = owner.busy && owner.op == record.opcode && owner.addr == record.line_addr;
      read = record.opcode inside {kls_pkg::ReqReadShared, kls_pkg::ReqReadUnique,
                                   kls_pkg::ReqCleanUnique};
      no_alloc_events++;
      check(known, $sformatf("no-allocate record of tracker %0d has no request", record.tracker));
      check(read, "no-allocate record of a non-read");
      check(record.set == set_t'(record.line_addr), "no-allocate record names another set");
      check(record.line_part == record.req_part, "no-allocate record charges another partition");
      return;
    end

    events_seen++;

    // Follow a deletion: the entry is invalid after it
    if (record.kind == kls_pkg::EvDeleted) begin
      deleted_seen[row] = 1'b1;
      if (event_tags.exists(row)) begin
        event_tags[row].valid = 1'b0;
      end
      return;
    end
    check(record.kind == kls_pkg::EvCommit, "event of unexpected kind");
    if (record.hit) begin
      hits_seen++;
    end
    if (record.alloc) begin
      allocs_seen++;
      check(!deleted_ways[record.way], $sformatf("deleted way %0d allocated", record.way));
    end
    // Check the flags, because only a fill puts a new line in a way
    check(record.line_valid, $sformatf(
          "commit record leaves set %0d way %0d invalid", record.set, record.way));
    if (!record.line_valid) begin
      return;
    end
    old = event_tags.exists(row) ? event_tags[row] : '0;
    old_line = {old.tag, set_t'(record.set)};
    found = old.valid && old_line == record.line_addr;
    check(found ? (record.hit && !record.alloc) : (record.alloc && !record.hit), $sformatf(
          "line %h commit with hit %0d alloc %0d, line %s in the way",
          record.line_addr,
          record.hit,
          record.alloc,
          found ? "found" : "new"
          ));
    if (old.valid && !found) begin
      foreach (trackers[index]) begin
        check(
            !(trackers[index].busy && looked_up[index] && trackers[index].addr == old_line &&
                trk_t'(index) != record.tracker),
            $sformatf("line %h replaced while tracker %0d uses it", old_line, index));
      end
    end
    entry = '0;
    entry.valid = 1'b1;
    entry.dirty = record.line_dirty;
    entry.stash = record.line_stash;
    entry.part = record.line_part;
    entry.tag = record.line_addr[kls_pkg::line_addr_width(Cfg)-1:SetWidth];
    entry.dir_mode = record.dir_mode;
    entry.dir = record.dir;
    check(record.line_addr[SetWidth-1:0] == record.set, "event line outside its set");
    for (int unsigned way = 0; way < Ways; way++) begin
      int unsigned other;
      other = record.set * Ways + way;
      if (way != record.way && event_tags.exists(other) && event_tags[other].valid) begin
        check(event_tags[other].tag != entry.tag, $sformatf(
              "line %h written to way %0d while way %0d holds it", record.line_addr, record.way, way
              ));
      end
    end
    event_tags[row] = entry;
  endfunction

  // Is an earlier request to the same line still open
  function automatic bit earlier_open(trk_t trk);
    foreach (trackers[index]) begin
      if (trk_t'(index) != trk && trackers[index].busy && trackers[index].addr == trackers[trk].addr &&
          trackers[index].admitted < trackers[trk].admitted) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Find a line in the event tag state
  function automatic int find_line(line_addr_t addr);
    for (int unsigned way = 0; way < Ways; way++) begin
      int unsigned row;
      row = addr[SetWidth-1:0] * Ways + way;
      if (event_tags.exists(
              row
          ) && event_tags[row].valid && event_tags[row].tag == addr[kls_pkg::line_addr_width(
              Cfg
          )-1:SetWidth]) begin
        return int'(row);
      end
    end
    return -1;
  endfunction

  // Is the latest value of a line in a committed write still to be done
  function automatic bit line_queued(line_addr_t addr);
    for (int unsigned index = 0; index < WbEntries; index++) begin
      if (wb_entries[index].busy && wb_entries[index].committed &&
          wb_entries[index].addr == addr && wb_entries[index].data == reference_line(
              addr
          )) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Sharer pool vectors, read through the backdoor of the small build's flip-flop array
  int pool_broken;
  int unsigned pool_commits;
  int unsigned pool_victims;

  `define KLS_TB_POOL_WORD u_dut.u_pipe.u_pool_port.u_pool.u_vector_ram.gen_flops.mem_q

  function automatic core_vec_t pool_vector(pool_idx_t index);
    return core_vec_t'(`KLS_TB_POOL_WORD[index]);
  endfunction

  // Cores whose private cache holds a line
  function automatic core_vec_t holders_of(line_addr_t addr);
    core_vec_t cores;
    for (int unsigned core = 0; core < Cores; core++) begin
      cores[core] = state_of(core_t'(core), addr) != StInvalid;
    end
    return cores;
  endfunction

  // Pool pointer of a line in the event tag state, or -1
  function automatic int pool_index_of(line_addr_t addr);
    int row;
    row = find_line(addr);
    if (row < 0 || event_tags[row].dir_mode != kls_pkg::DirPool) begin
      return -1;
    end
    return int'(event_tags[row].dir);
  endfunction

  function automatic kls_pkg::dir_mode_e dir_mode_of(line_addr_t addr);
    int row;
    row = find_line(addr);
    return (row < 0) ? kls_pkg::DirNone : event_tags[row].dir_mode;
  endfunction

  // Free entries of the writeback buffer
  function automatic int unsigned wb_free_count();
    int unsigned count;
    count = 0;
    for (int unsigned index = 0; index < WbEntries; index++) begin
      count += wb_entries[index].busy ? 0 : 1;
    end
    return count;
  endfunction

  function automatic int wb_first_free();
    for (int unsigned index = 0; index < WbEntries; index++) begin
      if (!wb_entries[index].busy) begin
        return int'(index);
      end
    end
    return 0;
  endfunction

  // Observe the cycle that ends at this edge and advance the models
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= cycle + 1;
    end else begin
      step();
      cycle <= cycle + 1;
    end
  end

  function automatic void step();
    if (trace) begin
      if (admit_valid)
        $display(
            "%0d admit trk %0d %s core %0d line %h",
            cycle,
            free_tracker,
            requests[0].op.name(),
            requests[0].core,
            requests[0].addr
        );
      if (u_dut.report_valid)
        $display(
            "%0d report trk %0d pass %s outcome %s sleep %s",
            cycle,
            u_dut.report.tracker,
            u_dut.report.pass.name(),
            u_dut.report.outcome.name(),
            u_dut.report.sleep.name()
        );
      if (event_valid)
        $display(
            "%0d event set %0d way %0d line %h hit %0d alloc %0d valid %0d dirty %0d mode %s dir %h",
            cycle,
            event_record.set,
            event_record.way,
            event_record.line_addr,
            event_record.hit,
            event_record.alloc,
            event_record.line_valid,
            event_record.line_dirty,
            event_record.dir_mode.name(),
            event_record.dir
        );
      if (da_req)
        $display(
            "%0d data array %s row %0d data %h",
            cycle,
            da_we ? "write" : "read",
            da_row,
            da_we ? da_wdata[31:0] : data_array[da_row][31:0]
        );
      if (hit_valid) $display("%0d hit data trk %0d %h", cycle, hit_trk, hit_data[31:0]);
      if (lb_wdata_valid) $display("%0d lb wdata trk %0d %h", cycle, lb_wdata_trk, lb_wdata[31:0]);
      if (retire_valid) $display("%0d retire trk %0d", cycle, u_dut.retire_trk);
      if (u_dut.issue_valid && u_dut.issue_ready)
        $display("%0d S0 trk %0d pass %s", cycle, u_dut.issue.tracker, u_dut.issue.pass.name());
      if (u_dut.u_pipe.s4_q.valid && u_dut.u_pipe.s4_q.write)
        $display("%0d S4 write set %0d", cycle, u_dut.u_pipe.s4_q.set);
      if (snp_send_valid)
        $display(
            "%0d snoop trk %0d %s line %h targets %b",
            cycle,
            snp_send_trk,
            snp_send_op.name(),
            snp_send_addr,
            snp_send_targets
        );
      if (acks.size() > 0 && acks[0].due <= cycle)
        $display(
            "%0d ack core %0d trk %0d compack %0d data %0d %h",
            cycle,
            acks[0].core,
            acks[0].trk,
            acks[0].compack,
            acks[0].data,
            acks[0].line[31:0]
        );
      if (acks_done_valid)
        $display("%0d acks done trk %0d data %0d", cycle, acks_done_trk, acks_done_data);
    end
    // Reads of this cycle see the line buffers before this cycle's writes
    if (miss_valid && miss_ready) begin
      message_t message;
      check(trackers[miss_trk].busy, "miss line for an idle tracker");
      message = '{
          due: 0,
          kind: MsgData,
          resp: miss_resp,
          no_alloc: miss_no_alloc,
          txn: miss_txn,
          trk: miss_trk,
          data: lb_data[miss_trk],
          poison: lb_poison[miss_trk],
          snoop_op: kls_pkg::SnpShared,
          addr: trackers[miss_trk].addr
      };
      check(miss_core == trackers[miss_trk].core && miss_txn == trackers[miss_trk].txn,
            "miss line carries the wrong requester");
      check(!earlier_open(miss_trk), $sformatf(
            "tracker %0d answered before an earlier request to line %h retired",
            miss_trk,
            trackers[miss_trk].addr
            ));
      check(miss_no_alloc || find_line(trackers[miss_trk].addr) >= 0, $sformatf(
            "line %h sent to core %0d before its fill commit", trackers[miss_trk].addr, miss_core));
      deliver(miss_core, message, 6);
      miss_turn = 1'b0;
    end
    if (wb_lb_valid) begin
      check(wb_entries[wb_lb_idx].busy && !wb_entries[wb_lb_idx].committed,
            "line copied into an idle writeback entry");
      wb_entries[wb_lb_idx].data = lb_data[wb_lb_trk];
      wb_entries[wb_lb_idx].data_addr = wb_entries[wb_lb_idx].addr;
    end

    // Make the writes of the last cycle visible
    foreach (lb_stage[index]) begin
      lb_data[lb_stage[index].trk]   = lb_stage[index].data;
      lb_poison[lb_stage[index].trk] = lb_stage[index].poison;
    end
    lb_stage = lb_now;
    lb_now   = {};

    // Ingress and retirement
    if (u_dut.report_valid && u_dut.report.pass == kls_pkg::PassLookup &&
        u_dut.report.outcome == kls_core_pkg::OutCommit) begin
      looked_up[u_dut.report.tracker] = 1'b1;
    end
    if (admit_valid) begin
      request_t request;
      request = requests.pop_front();
      check(!trackers[free_tracker].busy, "admission to a busy tracker");
      trackers[free_tracker] = '{
          busy: 1'b1,
          core: request.core,
          addr: request.addr,
          op: request.op,
          txn: request.txn,
          admitted: cycle
      };
      looked_up[free_tracker] = 1'b0;
      admitted_count++;
      last_progress = cycle;
    end
    if (retire_valid) begin
      retired_count++;
      last_progress = cycle;
      check(retire_part == part_t'(trackers[u_dut.retire_trk].core),
            "retirement charged to the wrong partition");
      check(!snoops[u_dut.retire_trk].busy, "tracker retires with a snoop outstanding");
      trackers[u_dut.retire_trk].busy = 1'b0;
    end

    // Data array
    if (da_req) begin
      if (da_we) begin
        data_array[da_row] = da_wdata;
      end else begin
        check(data_array.exists(da_row), $sformatf("read of unwritten data row %0d", da_row));
        da_read_q  = data_array.exists(da_row) ? data_array[da_row] : '0;
        da_error_q = (int'(da_row) == int'(data_error_row));
      end
    end

    // Lines forwarded from writeback entries
    if (mem_rd_valid && mem_rd_fwd) begin
      notice_t done;
      check(trackers[mem_rd_trk].busy && trackers[mem_rd_trk].addr == mem_rd_addr,
            "forwarded read for the wrong line");
      check(wb_entries[wb_rd_idx].data_addr == mem_rd_addr, $sformatf(
            "line %h forwarded from entry %0d, which holds line %h",
            mem_rd_addr,
            wb_rd_idx,
            wb_entries[wb_rd_idx].data_addr
            ));
      // The entry may already be reserved again, by this read's own no-allocate reservation
      check(
          !(wb_entries[wb_rd_idx].busy && !wb_entries[wb_rd_idx].committed &&
              wb_entries[wb_rd_idx].evict && wb_entries[wb_rd_idx].addr == mem_rd_addr),
          $sformatf(
          "line %h forwarded from entry %0d before its eviction is done", mem_rd_addr, wb_rd_idx));
      // A no-allocate unique read reserves a newer entry of its own line for its CompAckData
      for (int unsigned index = 0; index < WbEntries; index++) begin
        check(
            !(wb_entries[index].busy && wb_entries[index].committed &&
                wb_entries[index].addr == mem_rd_addr &&
                wb_entries[index].serial > wb_entries[wb_rd_idx].serial),
            $sformatf(
            "line %h forwarded from entry %0d while entry %0d is newer",
            mem_rd_addr,
            wb_rd_idx,
            index
            ));
      end
      lb_write(mem_rd_trk, wb_entries[wb_rd_idx].data, '0);
      done.due  = cycle + 3;
      done.trk  = mem_rd_trk;
      done.data = 1'b0;
      forward_done.push_back(done);
      forwards_seen++;
    end
    if (fwd_done_valid) begin
      void'(forward_done.pop_front());
    end

    // Memory reads
    if (mem_rd_valid && !mem_rd_fwd) begin
      read_t read;
      check(trackers[mem_rd_trk].busy && trackers[mem_rd_trk].addr == mem_rd_addr,
            "memory read for the wrong line");
      for (int unsigned index = 0; index < PendingWrites; index++) begin
        check(!(pending_writes[index].busy && pending_writes[index].addr == mem_rd_addr), $sformatf(
              "read of line %h while its memory write is in flight", mem_rd_addr));
      end
      for (int unsigned index = 0; index < WbEntries; index++) begin
        check(
            !(wb_entries[index].busy && (wb_entries[index].evict || wb_entries[index].committed) &&
                wb_entries[index].addr == mem_rd_addr),
            $sformatf("read of line %h while it sits in a writeback entry", mem_rd_addr));
      end
      read.due = cycle + mem_latency_min + random_below(mem_latency_max - mem_latency_min + 1);
      if (mem_interval != 0) begin
        if (read.due < last_read_due + mem_interval) begin
          read.due = last_read_due + mem_interval;
        end
        last_read_due = read.due;
      end
      if (first_read == 0) begin
        first_read = cycle;
      end
      read.trk  = mem_rd_trk;
      read.addr = mem_rd_addr;
      reads.push_back(read);
    end
    for (int index = reads.size() - 1; index >= 0; index--) begin
      if (reads[index].due <= cycle) begin
        notice_t done;
        lb_write(reads[index].trk, memory_line(reads[index].addr), '0);
        lines_read++;
        last_line_read = cycle;
        done.due = cycle + 2;
        done.trk = reads[index].trk;
        done.data = 1'b0;
        read_done.push_back(done);
        reads.delete(index);
      end
    end
    if (mem_rd_done_valid) begin
      void'(read_done.pop_front());
    end

    // Writeback entries
    if (wb_alloc_valid) begin
      int unsigned index;
      index = wb_alloc_idx;
      check(!wb_entries[index].busy, "reservation of a busy writeback entry");
      check(wb_alloc_evict ? wb_avail_evict : wb_avail_other, "reservation without availability");
      // Keep the old data, which stays in the entry until new data is written
      wb_entries[index].busy = 1'b1;
      wb_entries[index].committed = 1'b0;
      wb_entries[index].evict = wb_alloc_evict;
      wb_entries[index].acked = 1'b0;
      wb_entries[index].serial = ++serial_next;
      wb_entries[index].addr = wb_alloc_addr;
    end
    if (wb_fill_valid) begin
      check(wb_entries[wb_fill_idx].busy && wb_entries[wb_fill_idx].evict,
            "victim data into an entry not reserved for it");
      if (!wb_entries[wb_fill_idx].acked) begin
        wb_entries[wb_fill_idx].data = wb_fill_data;
        wb_entries[wb_fill_idx].data_addr = wb_entries[wb_fill_idx].addr;
      end
      check(wb_fill_poison == '0, "victim data poisoned");
    end
    wb_freed_next = 1'b0;
    if (wb_commit_valid) begin
      check(wb_entries[wb_commit_idx].busy && !wb_entries[wb_commit_idx].committed,
            "commit of an idle writeback entry");
      if (wb_commit_write) begin
        write_t write;
        wb_entries[wb_commit_idx].committed = 1'b1;
        // Complete writes in commit order, as the memory port issues them
        write.due = cycle + 2 + random_below(write_delay_max);
        if (writes.size() > 0 && write.due <= writes[writes.size()-1].due) begin
          write.due = writes[writes.size()-1].due + 1;
        end
        write.index = wb_commit_idx;
        writes.push_back(write);
      end else begin
        check(memory_line(wb_entries[wb_commit_idx].addr) == reference_line(
              wb_entries[wb_commit_idx].addr
              ) || !wb_entries[wb_commit_idx].evict || line_held_dirty(
              wb_entries[wb_commit_idx].addr) || line_queued(wb_entries[wb_commit_idx].addr),
              $sformatf("line %h dropped without its write", wb_entries[wb_commit_idx].addr));
        wb_entries[wb_commit_idx].busy = 1'b0;
        wb_freed_next = 1'b1;
      end
    end
    // Finish one write a cycle, held while an earlier write of its line waits for B
    if (!hold_writes && writes.size() > 0 && writes[0].due <= cycle) begin
      int unsigned entry;
      int slot;
      bit blocked;
      blocked = 1'b0;
      for (int unsigned pw = 0; pw < PendingWrites; pw++) begin
        blocked |= pending_writes[pw].busy &&
            pending_writes[pw].addr == wb_entries[writes[0].index].addr;
      end
      if (!blocked) begin
        entry = writes[0].index;
        slot  = -1;
        for (int unsigned pw = 0; pw < PendingWrites; pw++) begin
          check(!(pending_writes[pw].busy && pending_writes[pw].addr == wb_entries[entry].addr),
                $sformatf("two memory writes of line %h in flight", wb_entries[entry].addr));
          if (!pending_writes[pw].busy && slot < 0) begin
            slot = pw;
          end
        end
        check(slot >= 0, "pending-write table full");
        if (slot >= 0) begin
          pending_writes[slot] = '{
              busy: 1'b1,
              addr: wb_entries[entry].addr,
              due: cycle + 10 + random_below(60)
          };
        end
        memory[wb_entries[entry].addr] = wb_entries[entry].data;
        memory_writes++;
        wb_entries[entry].busy = 1'b0;
        wb_freed_next = 1'b1;
        void'(writes.pop_front());
      end
    end
    for (int unsigned pw = 0; pw < PendingWrites; pw++) begin
      if (pending_writes[pw].busy && pending_writes[pw].due <= cycle) begin
        pending_writes[pw].busy = 1'b0;
        pw_done_queue.push_back(pw);
      end
    end
    if (pw_done_valid) begin
      void'(pw_done_queue.pop_front());
    end

    // Snoops into the queue, then to the cores
    if (snp_send_valid) begin
      check(!snoops[snp_send_trk].busy, "second snoop for one tracker");
      check(snoop_fifo.size() < SnoopSlots, "snoop queue overflow");
      check(!snp_send_owner || $onehot(snp_send_targets), "owner snoop with several targets");
      snoops[snp_send_trk] = '{
          busy: 1'b1,
          targets: snp_send_targets,
          acked: '0,
          to_wb: snp_send_to_wb,
          wb_idx: snp_send_wb_idx,
          data: 1'b0,
          op: snp_send_op,
          addr: snp_send_addr
      };
      snoop_fifo.push_back(snp_send_trk);
      snoop_targets_of[snp_send_addr] = snp_send_targets;
      snoops_sent++;
    end
    if (snoop_fifo.size() > 0 && chance(snoop_ready_percent)) begin
      trk_t trk;
      trk = snoop_fifo.pop_front();
      for (int unsigned core = 0; core < Cores; core++) begin
        if (snoops[trk].targets[core]) begin
          message_t message;
          message = '{
              due: 0,
              kind: MsgSnoop,
              resp: kls_pkg::DataShared,
              no_alloc: 1'b0,
              txn: '0,
              trk: trk,
              data: '0,
              poison: '0,
              snoop_op: snoops[trk].op,
              addr: snoops[trk].addr
          };
          deliver(core_t'(core), message, 12);
        end
      end
    end

    // One ack a cycle from the cores
    if (acks.size() > 0 && acks[0].due <= cycle) begin
      ack_t ack;
      ack = acks.pop_front();
      if (ack.compack) begin
        notice_t notice;
        check(compack_expected[ack.trk], $sformatf("CompAck for tracker %0d not expected", ack.trk
              ));
        if (ack.data) begin
          lb_write(ack.trk, ack.line, '0);
        end
        notice.due  = cycle + 2;
        notice.trk  = ack.trk;
        notice.data = ack.data;
        compack_queue.push_back(notice);
      end else begin
        check(
            snoops[ack.trk].busy && snoops[ack.trk].targets[ack.core] &&
              !snoops[ack.trk].acked[ack.core],
            $sformatf("unexpected snoop ack from core %0d for tracker %0d", ack.core, ack.trk));
        snoops[ack.trk].acked[ack.core] = 1'b1;
        if (ack.data) begin
          snoops[ack.trk].data = 1'b1;
          if (snoops[ack.trk].to_wb) begin
            wb_entries[snoops[ack.trk].wb_idx].data = ack.line;
            wb_entries[snoops[ack.trk].wb_idx].acked = 1'b1;
            wb_entries[snoops[ack.trk].wb_idx].data_addr = wb_entries[snoops[ack.trk].wb_idx].addr;
          end else begin
            check(trackers[ack.trk].addr == snoops[ack.trk].addr,
                  "victim ack data would land in the line buffer of another line");
            lb_write(ack.trk, ack.line, '0);
          end
        end
        if (snoops[ack.trk].acked == snoops[ack.trk].targets) begin
          notice_t notice;
          notice.due  = cycle + 2;
          notice.trk  = ack.trk;
          notice.data = snoops[ack.trk].data;
          acks_done_queue.push_back(notice);
          snoops[ack.trk].busy = 1'b0;
        end
      end
    end
    if (acks_done_valid) begin
      void'(acks_done_queue.pop_front());
    end
    if (compack_valid) begin
      void'(compack_queue.pop_front());
    end

    // Response slots and the data channel
    if (data_reserve) begin
      data_used++;
    end
    if (rsp_reserve) begin
      rsp_used++;
    end
    if (hit_valid) begin
      hit_t hit;
      check(!hit_no_alloc, "hit data marked no-allocate");
      check(hit_core == trackers[hit_trk].core && hit_txn == trackers[hit_trk].txn,
            "hit data carries the wrong requester");
      check(!earlier_open(hit_trk), $sformatf(
            "tracker %0d answered before an earlier request to line %h retired",
            hit_trk,
            trackers[hit_trk].addr
            ));
      hit = '{
          trk: hit_trk,
          core: hit_core,
          txn: hit_txn,
          addr: trackers[hit_trk].addr,
          resp: hit_resp,
          data: hit_data,
          poison: hit_poison
      };
      hit_queue.push_back(hit);
      check(hit_queue.size() <= data_used, "hit data without a reserved slot");
      if (trackers[hit_trk].op == kls_pkg::ReqReadShared ||
          trackers[hit_trk].op == kls_pkg::ReqReadUnique ||
          trackers[hit_trk].op == kls_pkg::ReqCleanUnique) begin
        int unsigned latency;
        latency = int'(cycle - trackers[hit_trk].admitted);
        hit_latency_sum += latency;
        hit_latency_count++;
        if (latency > max_hit_latency) begin
          max_hit_latency = latency;
        end
      end
    end
    if (out_ready && hit_queue.size() > 0 && !(miss_valid && miss_ready)) begin
      hit_t hit;
      message_t message;
      hit = hit_queue.pop_front();
      data_used--;
      message = '{
          due: 0,
          kind: MsgData,
          resp: hit.resp,
          no_alloc: 1'b0,
          txn: hit.txn,
          trk: hit.trk,
          data: hit.data,
          poison: hit.poison,
          snoop_op: kls_pkg::SnpShared,
          addr: hit.addr
      };
      deliver(hit.core, message, 6);
      miss_turn = 1'b1;
    end
    if (rsp_valid) begin
      rsp_t rsp;
      check(rsp_core == trackers[rsp_trk].core && rsp_txn == trackers[rsp_trk].txn,
            "response carries the wrong requester");
      check(!earlier_open(rsp_trk), $sformatf(
            "tracker %0d answered before an earlier request to line %h retired",
            rsp_trk,
            trackers[rsp_trk].addr
            ));
      rsp = '{
          trk: rsp_trk,
          core: rsp_core,
          txn: rsp_txn,
          addr: trackers[rsp_trk].addr,
          rsp: rsp_type
      };
      rsp_queue.push_back(rsp);
      check(rsp_queue.size() <= rsp_used, "response without a reserved slot");
    end
    if (rsp_out_ready && rsp_queue.size() > 0) begin
      rsp_t rsp;
      message_t message;
      rsp = rsp_queue.pop_front();
      rsp_used--;
      message = '{
          due: 0,
          kind: (rsp.rsp == kls_pkg::RspComp) ? MsgComp : MsgWbComp,
          resp: kls_pkg::DataShared,
          no_alloc: 1'b0,
          txn: rsp.txn,
          trk: rsp.trk,
          data: '0,
          poison: '0,
          snoop_op: kls_pkg::SnpShared,
          addr: rsp.addr
      };
      deliver(rsp.core, message, 6);
    end
    if (pull_valid && pull_ready) begin
      message_t message;
      check(pull_core == trackers[pull_trk].core && trackers[pull_trk].op == kls_pkg::ReqWriteBack,
            "pull for a tracker without a WriteBack");
      check(!earlier_open(pull_trk), $sformatf(
            "pull of tracker %0d before an earlier request to line %h retired",
            pull_trk,
            trackers[pull_trk].addr
            ));
      foreach (snoops[index]) begin
        check(!(snoops[index].busy && snoops[index].addr == trackers[pull_trk].addr), $sformatf(
              "pull of line %h while snoop of tracker %0d waits for its acks",
              snoops[index].addr,
              index
              ));
      end
      message = '{
          due: 0,
          kind: MsgPull,
          resp: kls_pkg::DataShared,
          no_alloc: 1'b0,
          txn: pull_txn,
          trk: pull_trk,
          data: '0,
          poison: '0,
          snoop_op: kls_pkg::SnpShared,
          addr: trackers[pull_trk].addr
      };
      deliver(pull_core, message, 6);
    end
    if (core_wdata_valid) begin
      void'(wdata_queue.pop_front());
    end
    if (lb_wdata_valid) begin
      lb_write(lb_wdata_trk, lb_wdata, lb_wpoison);
    end

    // Events and errors
    if (event_valid) begin
      take_event(event_record);
      if (event_record.dir_mode == kls_pkg::DirPool) begin
        pool_commits++;
      end
    end
    if (snp_send_valid && u_dut.u_pipe.s6_q.valid && u_dut.u_pipe.s6_q.victim_pool) begin
      pool_victims++;
    end
    if (tag_error_valid) begin
      log_error(tag_error, error_set, tag_error_way);
    end
    if (data_error_valid) begin
      log_error(data_error, error_set, data_error_way);
    end
    if (wdata_error_valid) begin
      log_error(wdata_error, '0, '0);
    end
    if (ack_error_valid) begin
      log_error(ack_error, '0, '0);
    end
    if (pool_error_valid) begin
      log_error(pool_error, pool_error_set, pool_error_way);
    end

    // Cores take their messages and make traffic
    for (int unsigned core = 0; core < Cores; core++) begin
      for (int index = 0; index < inbox[core].size(); index++) begin
        if (inbox[core][index].due <= cycle) begin
          message_t message;
          message = inbox[core][index];
          inbox[core].delete(index);
          index--;
          core_receive(core_t'(core), message);
        end
      end
      if (traffic_on) begin
        core_traffic(core_t'(core));
      end
    end

    // Watch for a hang
    if (outstanding() && cycle - last_progress > StallLimit) begin
      check(1'b0, "no retirement for too long");
      last_progress = cycle;
    end
  endfunction

  // Is a line held dirty in some private cache
  function automatic bit line_held_dirty(line_addr_t addr);
    for (int unsigned core = 0; core < Cores; core++) begin
      if (state_of(
              core_t'(core), addr
          ) == StModified || (wb_buffer.exists(
              key(core_t'(core), addr)
          ) && !wb_given.exists(
              key(core_t'(core), addr)
          ))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Is any work left
  function automatic bit outstanding();
    return requests.size() > 0 || admitted_count != retired_count || pending.size() > 0;
  endfunction

  // Drive the inputs of the next cycle
  always @(negedge clk) begin
    drive();
  end

  function automatic void drive();
    int free_index;
    int unsigned free_count;

    // Initialization sweep and admission
    init_valid = rst_n && init_active;
    init_set = set_t'(init_next);
    admit_valid = 1'b0;
    admit = '0;
    if (rst_n && !init_active && requests.size() > 0 && free_valid &&
        requests[0].not_before <= cycle) begin
      admit_valid = 1'b1;
      admit.tracker = free_tracker;
      admit.op = requests[0].op;
      admit.addr = requests[0].addr;
      admit.core = requests[0].core;
      admit.part = part_t'(requests[0].core);
      admit.txn_id = requests[0].txn;
      admit.pool_credit = requests[0].op == kls_pkg::ReqReadShared && pool_available[admit.part];
    end

    // Data array and line buffers
    da_rdata = da_read_q;
    da_corrected = da_error_q && data_error_corrected;
    da_uncorrectable = da_error_q ? data_error_poison : '0;
    lb_pipe_data = lb_data[lb_pipe_trk];
    lb_pipe_poison = lb_poison[lb_pipe_trk];

    // Memory port
    free_count = wb_free_count();
    free_index = wb_first_free();
    wb_avail_evict = !block_wb && free_count > 0;
    wb_avail_other = !block_wb && free_count > WbReserved;
    wb_alloc_idx = wb_idx_t'(free_index);
    cmp_wb_hit = 1'b0;
    cmp_wb_idx = '0;
    for (int unsigned index = 0; index < WbEntries; index++) begin
      if (wb_entries[index].busy && wb_entries[index].addr == cmp_addr &&
          (!cmp_wb_hit || wb_entries[index].serial > wb_entries[cmp_wb_idx].serial)) begin
        cmp_wb_hit = 1'b1;
        cmp_wb_idx = wb_idx_t'(index);
      end
    end
    for (int unsigned index = 0; index < PendingWrites; index++) begin
      cmp_pw_vec[index] = pending_writes[index].busy && pending_writes[index].addr == cmp_addr;
    end
    fwd_done_valid = forward_done.size() > 0 && forward_done[0].due <= cycle;
    fwd_done_trk = (forward_done.size() > 0) ? forward_done[0].trk : '0;
    mem_rd_done_valid = read_done.size() > 0 && read_done[0].due <= cycle;
    mem_rd_done_trk = (read_done.size() > 0) ? read_done[0].trk : '0;
    pw_done_valid = pw_done_queue.size() > 0;
    pw_done_idx = (pw_done_queue.size() > 0) ? pw_idx_t'(pw_done_queue[0]) : '0;
    wb_freed = wb_freed_next;
    for (int unsigned index = 0; index < WbEntries; index++) begin
      wb_free[index] = !wb_entries[index].busy;
    end

    // Directory
    snp_avail = !block_snoop &&
        (snoop_fifo.size() + (snp_send_valid ? 1 : 0) + int'(snp_held)) < SnoopSlots;
    acks_done_valid = acks_done_queue.size() > 0 && acks_done_queue[0].due <= cycle;
    acks_done_trk = (acks_done_queue.size() > 0) ? acks_done_queue[0].trk : '0;
    acks_done_data = (acks_done_queue.size() > 0) ? acks_done_queue[0].data : 1'b0;
    compack_valid = compack_queue.size() > 0 && compack_queue[0].due <= cycle;
    compack_trk = (compack_queue.size() > 0) ? compack_queue[0].trk : '0;
    compack_data = (compack_queue.size() > 0) ? compack_queue[0].data : 1'b0;

    // Response output
    data_avail = !block_data && data_used < HitSlots;
    rsp_avail = !block_rsp && rsp_used < RspSlots;
    out_ready = chance(data_ready_percent);
    miss_ready = out_ready && (hit_queue.size() == 0 || miss_turn);
    rsp_out_ready = chance(rsp_ready_percent);
    pull_ready = chance(rsp_ready_percent);

    // Pulled write data
    core_wdata_valid = !hold_wdata && wdata_queue.size() > 0;
    core_wdata = '0;
    if (wdata_queue.size() > 0) begin
      core_wdata.tracker = wdata_queue[0].trk;
      core_wdata.data = wdata_queue[0].data;
    end
  endfunction

  // Advance the initialization sweep
  always @(posedge clk) begin
    if (rst_n && init_active && init_valid && init_ready) begin
      if (init_next == Sets - 1) begin
        init_active <= 1'b0;
      end
      init_next <= init_next + 1;
    end
  end

  // Reset every model
  task automatic reset_models();
    requests = {};
    reference.delete();
    memory.delete();
    cache_state.delete();
    cache_data.delete();
    pending.delete();
    wb_buffer.delete();
    wb_pulled.delete();
    wb_given.delete();
    for (int unsigned core = 0; core < Cores; core++) begin
      inbox[core] = {};
      next_txn[core] = '0;
      hold_compack[core] = 1'b0;
      wrong_compack[core] = 1'b0;
    end
    acks = {};
    wdata_queue = {};
    held_acks = {};
    lb_stage = {};
    lb_now = {};
    for (int unsigned index = 0; index < Trackers; index++) begin
      trackers[index] = '0;
      looked_up[index] = 1'b0;
      snoops[index] = '0;
      lb_data[index] = '0;
      lb_poison[index] = '0;
    end
    data_array.delete();
    da_read_q = '0;
    da_error_q = 1'b0;
    data_error_row = '1;
    data_error_corrected = 1'b0;
    data_error_poison = '0;
    expect_poison = 1'b0;
    poisoned_seen = 0;
    error_log = {};
    for (int unsigned index = 0; index < WbEntries; index++) begin
      wb_entries[index] = '0;
    end
    for (int unsigned index = 0; index < PendingWrites; index++) begin
      pending_writes[index] = '0;
    end
    reads = {};
    read_done = {};
    forward_done = {};
    writes = {};
    pw_done_queue = {};
    wb_freed_next = 1'b0;
    snoop_fifo = {};
    snoop_targets_of.delete();
    pool_broken = -1;
    pool_commits = 0;
    pool_victims = 0;
    acks_done_queue = {};
    compack_queue = {};
    hit_queue = {};
    rsp_queue = {};
    data_used = 0;
    rsp_used = 0;
    miss_turn = 1'b0;
    event_tags.delete();
    pool = {};
    admitted_count = 0;
    retired_count = 0;
    events_seen = 0;
    hits_seen = 0;
    allocs_seen = 0;
    no_allocs_seen = 0;
    no_alloc_events = 0;
    data_responses = 0;
    comp_seen = 0;
    snoops_sent = 0;
    memory_writes = 0;
    max_hit_latency = 0;
    hit_latency_sum = 0;
    hit_latency_count = 0;
    errors_expected = 0;
    errors_seen = 0;
    traffic_on = 1'b0;
    deleted_ways = '0;
    request_percent = 0;
    write_percent = 30;
    data_ready_percent = 100;
    rsp_ready_percent = 100;
    snoop_ready_percent = 100;
    ack_delay_max = 4;
    mem_latency_min = 20;
    mem_latency_max = 40;
    mem_interval = 0;
    write_delay_max = 6;
    hold_writes = 1'b0;
    forwards_seen = 0;
    serial_next = 0;
    last_read_due = 0;
    first_read = 0;
    last_line_read = 0;
    lines_read = 0;
    block_data = 1'b0;
    block_rsp = 1'b0;
    block_snoop = 1'b0;
    block_wb = 1'b0;
    hold_wdata = 1'b0;
  endtask

  // Reset the device and run the initialization sweep
  task automatic start_test(string name);
    part_cfg_t config_value;
    $display("tb_core: test %s", name);
    config_value = '0;
    config_value.way_mask = '1;
    config_value.min_lines = 16'd0;
    config_value.max_lines = 16'(Sets * Ways);
    config_value.reserved_trackers = 6'd2;
    config_value.max_trackers = 6'd40;
    config_value.reserved_entries = 7'd2;
    config_value.max_entries = 7'd32;
    config_value.weight = 4'd1;
    for (int unsigned part = 0; part < Partitions; part++) begin
      part_cfg[part] = config_value;
    end
    rst_n = 1'b0;
    reset_models();
    init_active = 1'b1;
    init_next   = 0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    last_progress = cycle;
    wait (!init_active);
    repeat (8) @(posedge clk);
  endtask

  // Wait until every request has finished
  task automatic wait_idle(longint unsigned limit);
    longint unsigned start;
    start = cycle;
    while ((outstanding() || acks.size() > 0 || writes.size() > 0 || hit_queue.size() > 0 ||
            wdata_queue.size() > 0) && cycle - start < limit) begin
      @(posedge clk);
    end
    check(!outstanding(), $sformatf(
          "work left after %0d cycles: %0d queued, %0d admitted, %0d retired, %0d pending",
          limit,
          requests.size(),
          admitted_count,
          retired_count,
          pending.size()
          ));
    repeat (4) @(posedge clk);
  endtask

  // Issue one request and wait for it
  task automatic request_and_wait(core_t core, kls_pkg::req_op_e op, line_addr_t addr);
    send_request(core, op, addr, 0);
    wait_idle(20_000);
  endtask

  // Line address in a set
  function automatic line_addr_t line_in_set(int unsigned set, int unsigned tag);
    return {tag_t'(tag), set_t'(set)};
  endfunction

  // Check the final state against the models
  task automatic final_checks();
    int unsigned lines[Partitions];
    for (int unsigned part = 0; part < Partitions; part++) begin
      lines[part] = 0;
    end

    // Every no-allocate answer has its record
    check(no_alloc_events == no_allocs_seen, $sformatf(
          "%0d no-allocate records for %0d no-allocate answers", no_alloc_events, no_allocs_seen));

    // Occupancy matches the valid lines
    foreach (event_tags[row]) begin
      if (event_tags[row].valid) begin
        lines[event_tags[row].part]++;
      end
    end
    for (int unsigned part = 0; part < Partitions; part++) begin
      check(skip_occupancy || occupancy[part] == 16'(lines[part]), $sformatf(
            "partition %0d occupancy %0d, %0d valid lines", part, occupancy[part], lines[part]));
    end

    // The directory covers every private copy
    foreach (cache_state[line_key]) begin
      core_t core;
      line_addr_t addr;
      int row;
      {core, addr} = line_key;
      row = find_line(addr);
      check(row >= 0, $sformatf("core %0d holds line %h that the slice lost", core, addr));
      if (row >= 0) begin
        tag_entry_t entry;
        entry = event_tags[row];
        case (entry.dir_mode)
          kls_pkg::DirOwner: begin
            check(core_t'(entry.dir) == core, $sformatf(
                  "line %h owned by core %0d, also held by core %0d", addr, entry.dir, core));
          end
          kls_pkg::DirCluster: begin
            check(entry.dir[core>>2] && cache_state[line_key] == StShared, $sformatf(
                  "line %h held by core %0d outside its cluster vector", addr, core));
          end
          kls_pkg::DirPool: begin
            check(cache_state[line_key] == StShared, $sformatf(
                  "line %h under a pool pointer held by core %0d in %s",
                  addr,
                  core,
                  cache_state[line_key].name()
                  ));
          end
          default: check(1'b0, $sformatf("line %h held by core %0d, directory empty", addr, core));
        endcase
      end
    end

    // Pool vectors name exactly the holders, and each partition's entries match its count
    begin
      int unsigned pool_lines[Partitions];
      for (int unsigned part = 0; part < Partitions; part++) begin
        pool_lines[part] = 0;
      end
      foreach (event_tags[row]) begin
        if (event_tags[row].valid && event_tags[row].dir_mode == kls_pkg::DirPool) begin
          line_addr_t addr;
          addr = {event_tags[row].tag, set_t'(row / Ways)};
          pool_lines[event_tags[row].part]++;
          if (int'(event_tags[row].dir) != pool_broken) begin
            check(pool_vector(pool_idx_t'(event_tags[row].dir)) == holders_of(addr), $sformatf(
                  "line %h pool vector %b, holders %b",
                  addr,
                  pool_vector(
                      pool_idx_t'(event_tags[row].dir)
                  ),
                  holders_of(
                      addr
                  )
                  ));
          end
        end
      end
      for (int unsigned part = 0; part < Partitions; part++) begin
        check(32'(pool_used[part]) == pool_lines[part], $sformatf(
              "partition %0d uses %0d pool entries, %0d lines under pool pointers",
              part,
              pool_used[part],
              pool_lines[part]
              ));
        check(32'(pool_used[part]) <= 32'(part_cfg[part].pool_quota), $sformatf(
              "partition %0d uses %0d pool entries, quota %0d",
              part,
              pool_used[part],
              part_cfg[part].pool_quota
              ));
      end
    end

    // Every line holds its latest data somewhere
    foreach (reference[addr]) begin
      int row;
      if (line_held_dirty(addr)) begin
        continue;
      end
      row = find_line(addr);
      if (row >= 0) begin
        check(data_array.exists(row) && data_array[row] == reference[addr], $sformatf(
              "line %h stale in the data array", addr));
      end else begin
        check(memory_line(addr) == reference[addr], $sformatf("line %h stale in memory", addr));
      end
    end
    check(u_dut.u_tracker.trk_q == '0, "trackers not idle at the end");
    $display(
        "tb_core:   %0d admitted, %0d hits, %0d allocations, %0d no-allocate, %0d snoops, %0d memory writes",
        admitted_count, hits_seen, allocs_seen, no_allocs_seen, snoops_sent, memory_writes);
  endtask

  // Release CompAcks a core has held back
  task automatic release_compacks();
    for (int unsigned core = 0; core < Cores; core++) begin
      hold_compack[core] = 1'b0;
    end
    foreach (held_acks[index]) begin
      send_ack(trackers[held_acks[index]].core, held_acks[index], 1'b1, 1'b0, '0, 4);
    end
    held_acks = {};
  endtask

  // Line addresses used by the tests
  line_addr_t test_lines[$];
  longint unsigned first_admit;
  longint unsigned last_admit;

  always @(posedge clk) begin
    if (rst_n && admit_valid) begin
      if (first_admit == 0) begin
        first_admit <= cycle;
      end
      last_admit <= cycle;
    end
  end

  // Wait until a core has its answer for a line
  task automatic wait_answer(core_t core, line_addr_t addr, longint unsigned limit);
    longint unsigned start;
    start = cycle;
    while (cycle - start < limit && pending.exists(
        key(core, addr)
    )) begin
      @(posedge clk);
    end
    check(!pending.exists(key(core, addr)), $sformatf(
          "core %0d got no answer for line %h", core, addr));
  endtask

  // Read lines into the slice and leave the directory empty
  task automatic preload(int unsigned count, int unsigned first_set, int unsigned tag);
    test_lines = {};
    for (int unsigned index = 0; index < count; index++) begin
      test_lines.push_back(line_in_set((first_set + index) % Sets, tag));
      send_request(0, kls_pkg::ReqReadShared, test_lines[index], 0);
    end
    wait_idle(50_000);
    foreach (test_lines[index]) begin
      send_request(0, kls_pkg::ReqEvict, test_lines[index], 0);
    end
    wait_idle(50_000);
  endtask

  // Back-to-back read hits
  task automatic test_hit_stream();
    int unsigned hits_before;
    int unsigned count;
    start_test("hit_stream");
    count = 256;
    preload(count, 0, 7);
    hits_before = hits_seen;
    max_hit_latency = 0;
    hit_latency_sum = 0;
    hit_latency_count = 0;
    first_admit = 0;
    foreach (test_lines[index]) begin
      send_request(core_t'(1 + index % (Cores - 1)), kls_pkg::ReqReadShared, test_lines[index], 0);
    end
    wait_idle(20_000);
    check(hits_seen - hits_before == count, $sformatf(
          "%0d of %0d reads hit", hits_seen - hits_before, count));
    check(last_admit - first_admit + 1 <= count + 2, $sformatf(
          "%0d hits admitted over %0d cycles", count, last_admit - first_admit + 1));
    check(max_hit_latency <= 10, $sformatf(
          "hit latency %0d cycles from admission to S5", max_hit_latency));
    $display(
        "tb_core:   %0d hits admitted in %0d cycles, admission to hit data %0d cycles at most, %0d.%0d on average",
        count, last_admit - first_admit + 1, max_hit_latency, hit_latency_sum / hit_latency_count,
        (hit_latency_sum * 10 / hit_latency_count) % 10);
    final_checks();
  endtask

  // Misses with fill from memory
  task automatic test_miss_fill();
    start_test("miss_fill");
    mem_latency_min = 40;
    mem_latency_max = 160;
    for (int unsigned index = 0; index < 40; index++) begin
      send_request(core_t'(index % Cores),
                   (index % 3 == 0) ? kls_pkg::ReqReadUnique : kls_pkg::ReqReadShared, line_in_set(
                   300 + index, 2), 0);
    end
    wait_idle(20_000);
    check(allocs_seen == 40, $sformatf("%0d of 40 misses allocated", allocs_seen));
    final_checks();
  endtask

  // Streaming misses against a memory of 150 cycles and one line every four cycles
  task automatic test_streaming();
    int unsigned count;
    longint unsigned span;
    start_test("streaming");
    count = 600;
    mem_latency_min = 150;
    mem_latency_max = 150;
    mem_interval = 4;
    for (int unsigned index = 0; index < count; index++) begin
      send_request(core_t'(index % Cores), kls_pkg::ReqReadShared, line_in_set(
                   index % Sets, 40 + index / Sets), 0);
    end
    wait_idle(50_000);
    span = last_line_read - first_read;
    check(lines_read == count, $sformatf("%0d of %0d lines read", lines_read, count));
    check(lines_read * 4 * 100 >= span * 90, $sformatf(
          "%0d lines in %0d cycles, under 90%% of one line every 4 cycles", lines_read, span));
    $display("tb_core:   %0d misses read in %0d cycles: %0d.%0d%% of one line every 4 cycles",
             lines_read, span, lines_read * 400 / span, (lines_read * 4000 / span) % 10);
    final_checks();
  endtask

  // Reads of a line a core has modified
  task automatic test_owned_read();
    line_addr_t addr;
    start_test("owned_read");
    addr = line_in_set(5, 3);
    request_and_wait(0, kls_pkg::ReqReadUnique, addr);
    core_write(0, addr);
    request_and_wait(1, kls_pkg::ReqReadShared, addr);
    check(state_of(0, addr) == StShared && state_of(1, addr) == StShared,
          "owner and reader not both shared after SnpShared");
    request_and_wait(2, kls_pkg::ReqReadUnique, addr);
    check(state_of(0, addr) == StInvalid && state_of(1, addr) == StInvalid,
          "sharers kept the line after ReadUnique");
    core_write(2, addr);
    request_and_wait(5, kls_pkg::ReqReadShared, addr);
    request_and_wait(6, kls_pkg::ReqReadUnique, addr);
    check(snoops_sent == 4, $sformatf("%0d snoops sent, 4 expected", snoops_sent));
    final_checks();
  endtask

  // Upgrades with and without exact naming
  task automatic test_upgrade();
    line_addr_t  addr;
    int unsigned data_before;
    start_test("upgrade");
    addr = line_in_set(9, 4);
    request_and_wait(0, kls_pkg::ReqReadShared, addr);
    check(state_of(0, addr) == StExclusive, "first reader not exclusive");
    request_and_wait(0, kls_pkg::ReqCleanUnique, addr);
    check(comp_seen == 1, "upgrade of the named owner not answered with RspComp");
    core_write(0, addr);
    request_and_wait(1, kls_pkg::ReqReadShared, addr);
    data_before = data_responses;
    request_and_wait(1, kls_pkg::ReqCleanUnique, addr);
    check(comp_seen == 1 && data_responses == data_before + 1,
          "upgrade under a cluster vector not answered with DataUnique");
    check(state_of(1, addr) == StExclusive && state_of(0, addr) == StInvalid,
          "upgrade left another holder");
    final_checks();
  endtask

  // WriteBack racing a read of the same line
  task automatic test_stale_writeback();
    line_addr_t  first;
    line_addr_t  second;
    int unsigned events_before;
    start_test("stale_writeback");
    first = line_in_set(11, 5);
    request_and_wait(0, kls_pkg::ReqReadUnique, first);
    core_write(0, first);
    send_request(1, kls_pkg::ReqReadUnique, first, 0);
    send_request(0, kls_pkg::ReqWriteBack, first, 0);
    wait_idle(20_000);
    check(state_of(1, first) == StExclusive, "reader did not get the line");
    check(event_tags[find_line(first)].dirty && event_tags[find_line(first
          )].dir_mode == kls_pkg::DirOwner && event_tags[find_line(first)].dir == 1,
          "snooped dirty data not kept, or the stale WriteBack changed the directory");
    second = line_in_set(11, 6);
    request_and_wait(2, kls_pkg::ReqReadUnique, second);
    core_write(2, second);
    send_request(2, kls_pkg::ReqWriteBack, second, 0);
    send_request(3, kls_pkg::ReqReadShared, second, 0);
    wait_idle(20_000);
    check(event_tags[find_line(second)].dirty, "accepted WriteBack left the line clean");
    events_before = hits_seen;
    core_write(1, first);
    request_and_wait(1, kls_pkg::ReqWriteBack, first);
    check(hits_seen == events_before + 1 && event_tags[find_line(first)].dirty,
          "WriteBack of the named owner not written");
    final_checks();
  endtask

  // Operations on one set at short distances
  task automatic test_same_set();
    longint unsigned start;
    start_test("same_set");
    start = cycle + 10;
    for (int unsigned gap = 0; gap < 6; gap++) begin
      send_request(0, kls_pkg::ReqReadShared, line_in_set(100 + gap, 1), start + gap * 20);
      send_request(1, kls_pkg::ReqReadShared, line_in_set(100 + gap, 2), start + gap * 20 + gap);
    end
    wait_idle(20_000);
    start = cycle + 10;
    for (int unsigned gap = 0; gap < 6; gap++) begin
      send_request(2, kls_pkg::ReqReadShared, line_in_set(100 + gap, 1), start + gap * 20);
      send_request(3, kls_pkg::ReqReadShared, line_in_set(100 + gap, 2), start + gap * 20 + gap);
    end
    wait_idle(20_000);

    // Fill a set, then miss twice at every distance so two victims are chosen close together
    for (int unsigned gap = 0; gap < 6; gap++) begin
      for (int unsigned tag = 1; tag <= Ways; tag++) begin
        send_request(core_t'(tag % Cores), kls_pkg::ReqReadUnique, line_in_set(120 + gap, tag), 0);
      end
    end
    wait_idle(20_000);
    for (int unsigned gap = 0; gap < 6; gap++) begin
      for (int unsigned tag = 1; tag <= Ways; tag++) begin
        core_write(core_t'(tag % Cores), line_in_set(120 + gap, tag));
      end
    end
    start = cycle + 10;
    for (int unsigned gap = 0; gap < 6; gap++) begin
      send_request(4, kls_pkg::ReqReadShared, line_in_set(120 + gap, 20), start + gap * 30);
      send_request(5, kls_pkg::ReqReadShared, line_in_set(120 + gap, 21), start + gap * 30 + gap);
    end
    wait_idle(20_000);

    // Look up a set around the cycle its fill pass writes it
    mem_latency_min = 30;
    mem_latency_max = 30;
    start = cycle + 10;
    for (int unsigned offset = 0; offset < 24; offset++) begin
      send_request(6, kls_pkg::ReqReadShared, line_in_set(140 + offset, 1), start + offset * 60);
      send_request(7, kls_pkg::ReqReadShared, line_in_set(140 + offset, 2),
                   start + offset * 60 + 25 + offset);
    end
    wait_idle(20_000);
    final_checks();
  endtask

  // A miss in a set whose every way is held
  task automatic test_all_held();
    line_addr_t lines[Ways];
    line_addr_t shared_miss;
    line_addr_t unique_miss;
    int unsigned writes_before;
    start_test("all_held");
    for (int unsigned way = 0; way < Ways; way++) begin
      lines[way] = line_in_set(200, 1 + way);
      request_and_wait(core_t'(way), kls_pkg::ReqReadShared, lines[way]);
      request_and_wait(core_t'(way), kls_pkg::ReqEvict, lines[way]);
    end
    for (int unsigned core = 0; core < Cores; core++) begin
      hold_compack[core] = 1'b1;
    end
    for (int unsigned way = 0; way < Ways; way++) begin
      send_request(core_t'(way), kls_pkg::ReqReadShared, lines[way], 0);
    end
    while (held_acks.size() < Ways) begin
      @(posedge clk);
    end
    for (int unsigned core = 0; core < Cores; core++) begin
      hold_compack[core] = 1'b0;
    end
    shared_miss   = line_in_set(200, 20);
    unique_miss   = line_in_set(200, 21);
    writes_before = memory_writes;
    send_request(0, kls_pkg::ReqReadShared, shared_miss, 0);
    send_request(1, kls_pkg::ReqReadUnique, unique_miss, 0);
    wait_answer(0, shared_miss, 5_000);
    wait_answer(1, unique_miss, 5_000);
    repeat (200) @(posedge clk);
    check(no_allocs_seen == 2, $sformatf("%0d no-allocate answers, 2 expected", no_allocs_seen));
    check(memory_writes == writes_before + 1, "no-allocate unique line not written to memory");
    release_compacks();
    wait_idle(20_000);
    final_checks();
  endtask

  // Resource sleeps and wake-ups
  task automatic test_resource_sleeps();
    int unsigned count_before;
    line_addr_t victims[Ways];
    start_test("resource_sleeps");
    preload(16, 400, 3);

    // Hit data slots
    block_data   = 1'b1;
    count_before = data_responses;
    foreach (test_lines[index]) begin
      send_request(1, kls_pkg::ReqReadShared, test_lines[index], 0);
    end
    repeat (300) @(posedge clk);
    check(data_responses == count_before, "hit data left without a slot");
    block_data = 1'b0;
    wait_idle(20_000);
    check(data_responses == count_before + 16, "sleepers on hit data slots did not finish");

    // Snoop slots
    block_snoop  = 1'b1;
    count_before = snoops_sent;
    foreach (test_lines[index]) begin
      send_request(2, kls_pkg::ReqReadShared, test_lines[index], 0);
    end
    repeat (300) @(posedge clk);
    check(snoops_sent == count_before, "snoop sent without a slot");
    block_snoop = 1'b0;
    wait_idle(20_000);
    check(snoops_sent == count_before + 16, "sleepers on snoop slots did not finish");

    // Response slots
    block_rsp = 1'b1;
    foreach (test_lines[index]) begin
      send_request(2, kls_pkg::ReqEvict, test_lines[index], 0);
    end
    repeat (300) @(posedge clk);
    check(retired_count + 16 == admitted_count, "Evict answered without a response slot");
    block_rsp = 1'b0;
    wait_idle(20_000);

    // Writeback entries for dirty victims
    for (int unsigned way = 0; way < Ways; way++) begin
      victims[way] = line_in_set(500, 1 + way);
      request_and_wait(core_t'(way), kls_pkg::ReqReadUnique, victims[way]);
      core_write(core_t'(way), victims[way]);
    end
    block_wb = 1'b1;
    count_before = allocs_seen;
    send_request(0, kls_pkg::ReqReadShared, line_in_set(500, 30), 0);
    send_request(1, kls_pkg::ReqReadShared, line_in_set(500, 31), 0);
    repeat (300) @(posedge clk);
    check(allocs_seen == count_before, "dirty victim evicted without a writeback entry");
    block_wb = 1'b0;
    wait_idle(20_000);
    check(allocs_seen == count_before + 2, "sleepers on writeback entries did not finish");
    final_checks();
  endtask

  // Backdoor words of set 300 (way 1 of the tag array), set 302 and set 301 (deletion map)
  // The arrays sit in 128-entry register files, so set 300 is row 2, entry 44.
  `define KLS_TB_TAG_WORD(
      way) \
      u_dut.u_pipe.u_arrays.gen_way[way].u_ram.gen_macros.gen_row[2].gen_column[0].gen_fakeregfile_128x64.u_macro.u_model.mem
  `define KLS_TB_REPL_WORD \
      u_dut.u_pipe.u_arrays.u_repl_ram.gen_macros.gen_row[2].gen_column[0].gen_fakeregfile_128x64.u_macro.u_model.mem
  `define KLS_TB_MAP_WORD \
      u_dut.u_pipe.u_arrays.u_map_ram.gen_macros.gen_row[2].gen_column[0].gen_fakeregfile_128x64.u_macro.u_model.mem

  logic [Ways-1:0] map_plain;
  logic [kls_lib_pkg::kls_secded_check_width(Ways)-1:0] map_check;

  kls_secded_enc #(
      .DataWidth(Ways)
  ) u_map_enc (
      .data_i (map_plain),
      .check_o(map_check)
  );

  // Log an error report of the core, several of which can come in one cycle
  function automatic void log_error(kls_pkg::err_e code, set_t set, way_t way);
    error_log.push_back('{code: code, set: set, way: way});
    errors_seen++;
    check(errors_seen <= errors_expected, $sformatf(
          "unexpected error %s at set %0d way %0d", code.name(), set, way));
  endfunction

  // Look for a logged error
  function automatic bit error_logged(kls_pkg::err_e code, int unsigned set, int unsigned way);
    foreach (error_log[index]) begin
      if (error_log[index].code == code && error_log[index].set == set_t'(set) &&
            (way == Ways || error_log[index].way == way_t'(way))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Tag, map and data errors, and a deleted way
  task automatic test_errors();
    line_addr_t first;
    line_addr_t second;
    logic [63:0] saved;
    int unsigned no_alloc_before;
    start_test("errors");
    skip_occupancy = 1'b1;
    first = line_in_set(300, 1);
    second = line_in_set(300, 2);
    request_and_wait(0, kls_pkg::ReqReadShared, first);
    request_and_wait(0, kls_pkg::ReqEvict, first);
    request_and_wait(1, kls_pkg::ReqReadShared, second);
    request_and_wait(1, kls_pkg::ReqEvict, second);
    check(find_line(first) == 300 * Ways && find_line(second) == 300 * Ways + 1,
          "first lines of an empty set not placed in ways 0 and 1");

    // A correctable tag error is reported and written back by a pass over another way
    saved = `KLS_TB_TAG_WORD(1) [44];
    `KLS_TB_TAG_WORD(1) [44] = saved ^ 64'h20;
    errors_expected = 1;
    request_and_wait(2, kls_pkg::ReqReadShared, first);
    check(error_logged(kls_pkg::ErrTagCorrected, 300, 1), "correctable tag error not reported");
    check(`KLS_TB_TAG_WORD(1) [44] == saved, "corrected tag entry not written back");

    // An uncorrectable tag error drops the entry
    `KLS_TB_TAG_WORD(1) [44] = saved ^ 64'h220;
    event_tags[300*Ways+1].valid = 1'b0;
    errors_expected = 1000;
    request_and_wait(3, kls_pkg::ReqReadShared, second);
    check(error_logged(kls_pkg::ErrTagFatal, 300, 1), "uncorrectable tag error not reported");
    repeat (40) @(posedge clk);
    check(deleted_seen.exists(300 * Ways + 1), "entry with an uncorrectable tag error not deleted");
    check(find_line(second) >= 0 && find_line(second) != 300 * Ways + 1,
          "line with a broken tag entry not placed in another way");

    // Data errors: corrected, then poisoned
    data_error_row = 300 * Ways;
    data_error_corrected = 1'b1;
    request_and_wait(4, kls_pkg::ReqReadShared, first);
    check(error_logged(kls_pkg::ErrDataCorrected, 300, 0), "corrected data error not reported");
    data_error_corrected = 1'b0;
    data_error_poison = 4'b0100;
    expect_poison = 1'b1;
    request_and_wait(5, kls_pkg::ReqReadShared, first);
    check(poisoned_seen == 1, "uncorrectable data not returned poisoned");
    check(error_logged(kls_pkg::ErrDataPoisoned, 300, 0), "uncorrectable data not reported");
    data_error_row = '1;
    data_error_poison = '0;
    expect_poison = 1'b0;

    // Deletion map errors in set 302
    saved = `KLS_TB_MAP_WORD[46];
    `KLS_TB_MAP_WORD[46] = saved ^ 64'h2;
    request_and_wait(6, kls_pkg::ReqReadShared, line_in_set(302, 1));
    check(error_logged(kls_pkg::ErrMapCorrected, 302, Ways), "correctable map error not reported");
    check(`KLS_TB_MAP_WORD[46] == saved, "corrected map row not written back");
    `KLS_TB_MAP_WORD[46] = saved ^ 64'h6;
    no_alloc_before = no_allocs_seen;
    request_and_wait(7, kls_pkg::ReqReadShared, line_in_set(302, 2));
    check(error_logged(kls_pkg::ErrMapFatal, 302, Ways), "uncorrectable map error not reported");
    check(no_allocs_seen == no_alloc_before + 1, "set with a broken map allocated a way");

    // A deleted way in set 301 is never allocated
    map_plain = '0;
    map_plain[3] = 1'b1;
    #1;
    `KLS_TB_MAP_WORD[45] = 64'({map_check, map_plain});
    deleted_ways = map_plain;
    for (int unsigned tag = 1; tag <= 2 * Ways; tag++) begin
      request_and_wait(core_t'(tag % Cores), kls_pkg::ReqReadUnique, line_in_set(301, tag));
      core_write(core_t'(tag % Cores), line_in_set(301, tag));
    end
    deleted_ways = '0;
    check(!event_tags.exists(301 * Ways + 3), "deleted way 3 of set 301 written");
    final_checks();
    skip_occupancy = 1'b0;
  endtask

  // Reference tree pseudo-LRU of one partition in one set: a zero bit points toward way 0
  logic [Ways-2:0] model_tree;

  function automatic void model_touch(int unsigned way);
    int unsigned node;
    node = 0;
    for (int unsigned level = 0; level < WayWidth; level++) begin
      bit right;
      right = way[WayWidth-1-level];
      model_tree[node] = !right;
      node = 2 * node + 1 + right;
    end
  endfunction

  function automatic int unsigned model_victim();
    int unsigned node;
    node = 0;
    for (int unsigned level = 0; level < WayWidth; level++) begin
      node = 2 * node + 1 + model_tree[node];
    end
    return node - (Ways - 1);
  endfunction

  // Replacement order with hits at every distance
  task automatic test_replacement();
    line_addr_t lines[Ways];
    int unsigned next_tag;
    longint unsigned start;
    start_test("replacement");
    model_tree = '0;
    next_tag   = 1;
    for (int unsigned way = 0; way < Ways; way++) begin
      lines[way] = line_in_set(320, next_tag);
      next_tag++;
      request_and_wait(0, kls_pkg::ReqReadShared, lines[way]);
      request_and_wait(0, kls_pkg::ReqEvict, lines[way]);
      check(find_line(lines[way]) == 320 * Ways + model_victim(), $sformatf(
            "fill %0d of an empty set took way %0d, not way %0d",
            way,
            find_line(
                lines[way]
            ) - 320 * Ways,
            model_victim()
            ));
      model_touch(find_line(lines[way]) - 320 * Ways);
    end
    for (int unsigned gap = 1; gap <= 6; gap++) begin
      int unsigned order  [4];
      int unsigned victim;
      line_addr_t  fresh;

      // Hit four ways at this distance, each the one the tree points to, so every lost update
      // changes the next victim
      start = cycle + 10;
      for (int unsigned index = 0; index < 4; index++) begin
        line_addr_t addr;
        order[index] = model_victim();
        addr = {event_tags[320*Ways+order[index]].tag, set_t'(320)};
        send_request(4, kls_pkg::ReqReadShared, addr, start + index * gap);
        model_touch(order[index]);
      end
      wait_idle(5_000);
      check(`KLS_TB_REPL_WORD[64][Ways-2:0] == model_tree, $sformatf(
            "hits %0d cycles apart: tree %b, reference %b",
            gap,
            `KLS_TB_REPL_WORD[64][Ways-2:0],
            model_tree
            ));
      for (int unsigned index = 0; index < 4; index++) begin
        send_request(4, kls_pkg::ReqEvict, {event_tags[320*Ways+order[index]].tag, set_t'(320)}, 0);
      end
      wait_idle(5_000);

      // The next miss replaces the way the tree points to
      victim = model_victim();
      fresh  = line_in_set(320, next_tag);
      next_tag++;
      request_and_wait(0, kls_pkg::ReqReadShared, fresh);
      check(find_line(fresh) == 320 * Ways + victim, $sformatf(
            "hits %0d cycles apart: miss replaced way %0d, tree points to way %0d",
            gap,
            find_line(
                fresh
            ) - 320 * Ways,
            victim
            ));
      model_touch(victim);
      request_and_wait(0, kls_pkg::ReqEvict, fresh);
    end
    final_checks();
  endtask

  // Give every partition the same pool quota
  task automatic set_pool_quota(int unsigned quota);
    for (int unsigned part = 0; part < Partitions; part++) begin
      part_cfg_t config_value;
      config_value = part_cfg[part];
      config_value.pool_quota = 11'(quota);
      part_cfg[part] = config_value;
    end
    repeat (4) @(posedge clk);
  endtask

  // Make a line shared by cores 0 and 4 of partition 0, with core 0 its first owner
  task automatic share_line(line_addr_t addr);
    request_and_wait(0, kls_pkg::ReqReadUnique, addr);
    core_write(0, addr);
    request_and_wait(4, kls_pkg::ReqReadShared, addr);
  endtask

  // Lines that become shared draw pool entries up to the quota, and fall back to the cluster vector
  task automatic test_pool_draw();
    line_addr_t  line;
    line_addr_t  other;
    line_addr_t  foreign;
    int          index;
    int unsigned snoops_before;
    start_test("pool_draw");
    set_pool_quota(1);
    line = line_in_set(1000 % Sets, 1);
    share_line(line);
    index = pool_index_of(line);
    check(index >= 0, $sformatf(
          "line %h shared by its own partition is under %s", line, dir_mode_of(line).name()));
    check(snoop_targets_of.exists(line) && snoop_targets_of[line] == core_vec_t'(8'b0000_0001),
          "ReadShared of an owned line did not snoop the owner alone");
    check(pool_used[0] == 11'd1, $sformatf(
          "partition 0 uses %0d pool entries, 1 expected", pool_used[0]));

    // A reader of another partition joins the vector without a snoop
    snoops_before = snoops_sent;
    request_and_wait(1, kls_pkg::ReqReadShared, line);
    check(snoops_sent == snoops_before, "read of a line under a pool pointer sent a snoop");
    check(index >= 0 && pool_vector(pool_idx_t'(index)) == core_vec_t'(8'b0001_0011), $sformatf(
          "pool vector %b after reads of cores 0, 4 and 1", pool_vector(pool_idx_t'(index))));
    check(pool_used[0] == 11'd1 && pool_used[1] == 11'd0,
          "a read of a pool line changed the counts");
    check(pool_available[1], "credit of partition 1 not returned at its lookup");

    // Partition 0 is at its quota, so its next shared line takes the cluster vector
    other = line_in_set(1001 % Sets, 1);
    check(!pool_available[0], "partition 0 offered a credit at its quota");
    share_line(other);
    check(dir_mode_of(other) == kls_pkg::DirCluster, $sformatf(
          "line shared past the quota is under %s", dir_mode_of(other).name()));
    check(pool_used[0] == 11'd1, $sformatf(
          "partition 0 uses %0d pool entries past its quota", pool_used[0]));

    // A line of partition 2 shared by a reader of partition 1 takes the cluster vector
    foreign = line_in_set(1002 % Sets, 1);
    request_and_wait(2, kls_pkg::ReqReadUnique, foreign);
    request_and_wait(1, kls_pkg::ReqReadShared, foreign);
    check(dir_mode_of(foreign) == kls_pkg::DirCluster, $sformatf(
          "line of partition 2 shared by partition 1 is under %s", dir_mode_of(foreign).name()));
    check(pool_used[1] == 11'd0 && pool_used[2] == 11'd0 && pool_available[1],
          "a read across partitions used a pool entry or kept its credit");
    final_checks();
  endtask

  // Upgrades and ReadUnique under a pool vector
  task automatic test_pool_upgrade();
    line_addr_t  line;
    int unsigned comp_before;
    int unsigned data_before;
    int unsigned snoops_before;
    start_test("pool_upgrade");
    set_pool_quota(4);

    // Invalidate the other holders, then answer RspComp
    line = line_in_set(1010 % Sets, 1);
    share_line(line);
    request_and_wait(1, kls_pkg::ReqReadShared, line);
    check(pool_index_of(line) >= 0, "shared line not under a pool pointer");
    comp_before = comp_seen;
    data_before = data_responses;
    request_and_wait(4, kls_pkg::ReqCleanUnique, line);
    check(snoop_targets_of[line] == core_vec_t'(8'b0000_0011), $sformatf(
          "upgrade of core 4 snooped %b, cores 0 and 1 expected", snoop_targets_of[line]));
    check(comp_seen == comp_before + 1 && data_responses == data_before,
          "upgrade of a core in the pool vector not answered with RspComp");
    check(dir_mode_of(line) == kls_pkg::DirOwner && event_tags[find_line(line)].dir == 'd4,
          "upgrade did not leave core 4 the owner");
    check(pool_used[0] == 11'd0, "pool entry not freed by the upgrade");

    // The last holder upgrades without a snoop
    line = line_in_set(1011 % Sets, 1);
    share_line(line);
    request_and_wait(0, kls_pkg::ReqEvict, line);
    check(pool_index_of(line) >= 0, "Evict of one of two holders left the pool pointer");
    snoops_before = snoops_sent;
    comp_before   = comp_seen;
    request_and_wait(4, kls_pkg::ReqCleanUnique, line);
    check(snoops_sent == snoops_before && comp_seen == comp_before + 1,
          "upgrade of the only core in the pool vector snooped or sent data");
    check(dir_mode_of(line) == kls_pkg::DirOwner && pool_used[0] == 11'd0,
          "upgrade of the last holder kept its pool entry");

    // ReadUnique invalidates every holder and frees the entry
    line = line_in_set(1012 % Sets, 1);
    share_line(line);
    data_before = data_responses;
    request_and_wait(5, kls_pkg::ReqReadUnique, line);
    check(snoop_targets_of[line] == core_vec_t'(8'b0001_0001), $sformatf(
          "ReadUnique snooped %b, cores 0 and 4 expected", snoop_targets_of[line]));
    check(data_responses == data_before + 1 && dir_mode_of(line
          ) == kls_pkg::DirOwner && pool_used[0] == 11'd0,
          "ReadUnique under a pool vector did not end with the owner");
    final_checks();
  endtask

  // Evicts and a dropped WriteBack clear their bit, and the last one frees the entry
  task automatic test_pool_evict();
    line_addr_t line;
    int         index;
    start_test("pool_evict");
    set_pool_quota(4);
    line = line_in_set(1020 % Sets, 1);
    share_line(line);
    request_and_wait(1, kls_pkg::ReqReadShared, line);
    index = pool_index_of(line);
    request_and_wait(1, kls_pkg::ReqEvict, line);
    check(index >= 0 && pool_index_of(line) == index && pool_vector(pool_idx_t'(index)
          ) == core_vec_t'(8'b0001_0001), "Evict of core 1 did not clear its bit alone");
    request_and_wait(0, kls_pkg::ReqEvict, line);
    check(pool_index_of(line) == index && pool_used[0] == 11'd1, "entry freed with a holder left");
    request_and_wait(4, kls_pkg::ReqEvict, line);
    check(dir_mode_of(line) == kls_pkg::DirNone && pool_used[0] == 11'd0, $sformatf(
          "Evict of the last holder left %s and %0d entries", dir_mode_of(line).name(), pool_used[0]
          ));

    // A WriteBack that loses its line to a ReadShared clears the sender's bit
    line = line_in_set(1021 % Sets, 1);
    request_and_wait(0, kls_pkg::ReqReadUnique, line);
    core_write(0, line);
    send_request(4, kls_pkg::ReqReadShared, line, 0);
    send_request(0, kls_pkg::ReqWriteBack, line, 0);
    wait_idle(20_000);
    index = pool_index_of(line);
    check(index >= 0 && pool_vector(pool_idx_t'(index)) == core_vec_t'(8'b0001_0000), $sformatf(
          "dropped WriteBack left %s vector %b",
          dir_mode_of(
              line
          ).name(),
          (index >= 0) ? pool_vector(
              pool_idx_t'(index)
          ) : '0
          ));
    final_checks();
  endtask

  // Corrected and uncorrectable pool vectors
  task automatic test_pool_errors();
    line_addr_t line;
    int index;
    int row;
    logic [Cores+kls_lib_pkg::kls_secded_check_width(Cores)-1:0] broken;
    int unsigned comp_before;
    int unsigned data_before;
    start_test("pool_errors");
    set_pool_quota(4);
    errors_expected = 1000;
    line = line_in_set(1030 % Sets, 1);
    share_line(line);
    index = pool_index_of(line);
    row   = find_line(line);
    check(index >= 0, "shared line not under a pool pointer");

    // A single flipped bit is corrected, reported and written back with the new reader
    `KLS_TB_POOL_WORD[index] = `KLS_TB_POOL_WORD[index] ^ (1 << 6);
    request_and_wait(1, kls_pkg::ReqReadShared, line);
    check(error_logged(kls_pkg::ErrPoolCorrected, 1030 % Sets, row % Ways),
          "corrected pool vector not reported");
    check(pool_vector(pool_idx_t'(index)) == core_vec_t'(8'b0001_0011), $sformatf(
          "pool vector %b after a corrected read by core 1", pool_vector(pool_idx_t'(index))));

    // Two flipped bits count as every core and are never written
    `KLS_TB_POOL_WORD[index] = `KLS_TB_POOL_WORD[index] ^ (3 << 5);
    broken = `KLS_TB_POOL_WORD[index];
    pool_broken = index;
    data_before = data_responses;
    request_and_wait(2, kls_pkg::ReqReadShared, line);
    check(error_logged(kls_pkg::ErrPoolFatal, 1030 % Sets, row % Ways),
          "uncorrectable pool vector not reported");
    check(data_responses == data_before + 1 && state_of(2, line) == StShared,
          "read of a line with a broken pool vector not answered DataShared");
    request_and_wait(0, kls_pkg::ReqEvict, line);
    check(`KLS_TB_POOL_WORD[index] == broken && pool_index_of(line) == index,
          "broken pool vector written or dropped");
    comp_before = comp_seen;
    data_before = data_responses;
    request_and_wait(4, kls_pkg::ReqCleanUnique, line);
    check(snoop_targets_of[line] == core_vec_t'(8'b1110_1111), $sformatf(
          "upgrade under a broken vector snooped %b, every other core expected",
          snoop_targets_of[line]
          ));
    check(comp_seen == comp_before && data_responses == data_before + 1,
          "upgrade under a broken pool vector not answered with DataUnique");
    check(dir_mode_of(line) == kls_pkg::DirOwner && pool_used[0] == 11'd0,
          "upgrade under a broken vector kept the pool entry");
    pool_broken = -1;
    final_checks();
  endtask

  // A victim under a pool pointer is snooped in exactly its holders and frees its entry
  task automatic test_pool_victim();
    line_addr_t  line;
    int unsigned tag;
    start_test("pool_victim");
    set_pool_quota(4);
    line = line_in_set(1040 % Sets, 1);
    share_line(line);
    request_and_wait(1, kls_pkg::ReqReadShared, line);
    check(pool_index_of(line) >= 0, "shared line not under a pool pointer");
    tag = 2;
    while (find_line(
        line
    ) >= 0 && tag < 4 * Ways) begin
      request_and_wait(2, kls_pkg::ReqReadShared, line_in_set(1040 % Sets, tag));
      tag++;
    end
    check(find_line(line) < 0, "pool line never chosen as a victim");
    check(snoop_targets_of.exists(line) && snoop_targets_of[line] == core_vec_t'(8'b0001_0011),
          $sformatf("victim snooped in %b, cores 0, 1 and 4 expected", snoop_targets_of[line]));
    check(pool_used[0] == 11'd0, "victim kept its pool entry");
    check(memory_line(line) == reference_line(line), "dirty victim under a pool pointer lost");
    final_checks();
  endtask

  // Random traffic against the flat memory model
  task automatic test_random(string name, int unsigned lines, int unsigned sets,
                             int unsigned cycles, int unsigned percent,
                             int unsigned write_delay = 6, int unsigned quota = 0);
    start_test(name);
    write_delay_max = write_delay;
    set_pool_quota(quota);
    for (int unsigned index = 0; index < lines; index++) begin
      pool.push_back(line_in_set(600 + index % sets, 1 + index / sets));
    end
    request_percent = percent;
    trace = $test$plusargs("trace_random");
    write_percent = 40;
    data_ready_percent = 70;
    rsp_ready_percent = 70;
    snoop_ready_percent = 60;
    ack_delay_max = 12;
    mem_latency_min = 20;
    mem_latency_max = 120;
    traffic_on = 1'b1;
    repeat (cycles) @(posedge clk);
    traffic_on = 1'b0;
    wait_idle(50_000);
    if (write_delay > 6) begin
      $display("tb_core:   %0d reads forwarded from writeback entries", forwards_seen);
      check(forwards_seen > 0, "no read was forwarded from a writeback entry");
    end
    if (quota != 0) begin
      $display("tb_core:   %0d commits under pool pointers, %0d victims under pool pointers",
               pool_commits, pool_victims);
      check(pool_commits != 0 && pool_victims != 0, "random traffic never used the sharer pool");
    end
    final_checks();
  endtask

  // Reads of lines whose eviction is still in a writeback entry
  task automatic test_forward();
    line_addr_t lines[Ways];
    int unsigned reads_before;
    int unsigned forwards_before;
    start_test("forward");

    // Make every way dirty, half in the slice and half in the owning core
    for (int unsigned way = 0; way < Ways; way++) begin
      lines[way] = line_in_set(77, 1 + way);
      request_and_wait(core_t'(way % Cores), kls_pkg::ReqReadUnique, lines[way]);
      core_write(core_t'(way % Cores), lines[way]);
      if (way % 2 == 0) begin
        request_and_wait(core_t'(way % Cores), kls_pkg::ReqWriteBack, lines[way]);
      end
    end

    // Evict them all, then read them back while their writes wait
    // One partition's replacement tree visits every way in turn
    hold_writes = 1'b1;
    for (int unsigned way = 0; way < Ways; way++) begin
      send_request(3, kls_pkg::ReqReadShared, line_in_set(77, 40 + way), 0);
      wait_answer(3, line_in_set(77, 40 + way), 5_000);
    end
    repeat (20) @(posedge clk);
    check(writes.size() == Ways, $sformatf(
          "%0d of %0d evictions wait for their write", writes.size(), Ways));
    reads_before = lines_read;
    forwards_before = forwards_seen;
    for (int unsigned way = 0; way < Ways; way++) begin
      send_request(core_t'((way + 5) % Cores),
                   (way % 2 == 0) ? kls_pkg::ReqReadShared : kls_pkg::ReqReadUnique, lines[way], 0);
    end
    while (admitted_count != retired_count || requests.size() > 0) begin
      @(posedge clk);
    end
    hold_writes = 1'b0;
    wait_idle(20_000);
    $display("tb_core:   %0d of %0d evicted lines forwarded, %0d read from memory",
             forwards_seen - forwards_before, Ways, lines_read - reads_before);
    check(forwards_seen - forwards_before == Ways && lines_read == reads_before, $sformatf(
          "%0d of %0d reads forwarded, %0d lines read from memory",
          forwards_seen - forwards_before,
          Ways,
          lines_read - reads_before
          ));
    wait_writes(5_000);
    final_checks();
  endtask

  // Wait for the model's memory writes
  task automatic wait_writes(longint unsigned limit);
    longint unsigned start;
    start = cycle;
    while (writes.size() > 0 && cycle - start < limit) begin
      @(posedge clk);
    end
    check(writes.size() == 0, $sformatf("%0d writes left after %0d cycles", writes.size(), limit));
  endtask

  // Reset in the middle of traffic, then check the slice serves again
  task automatic test_reset_in_traffic();
    start_test("reset_in_traffic");
    for (int unsigned index = 0; index < 256; index++) begin
      pool.push_back(line_in_set(700 + index % 32, 1 + index / 32));
    end
    request_percent = 20;
    data_ready_percent = 70;
    rsp_ready_percent = 70;
    snoop_ready_percent = 60;
    mem_latency_max = 120;
    traffic_on = 1'b1;
    repeat (3_000) @(posedge clk);
    check(admitted_count != retired_count, "no work in flight when reset comes");
    start_test("reset_in_traffic, after reset");
    for (int unsigned index = 0; index < 32; index++) begin
      send_request(core_t'(index % Cores), kls_pkg::ReqReadUnique, line_in_set(700 + index, 1), 0);
    end
    wait_idle(20_000);
    for (int unsigned index = 0; index < 32; index++) begin
      core_write(core_t'(index % Cores), line_in_set(700 + index, 1));
      send_request(core_t'((index + 1) % Cores), kls_pkg::ReqReadShared, line_in_set(700 + index, 1
                   ), 0);
    end
    wait_idle(20_000);
    check(allocs_seen == 32, $sformatf("%0d of 32 misses allocated after reset", allocs_seen));
    final_checks();
  endtask

  // Occupancy limits and way masks
  task automatic test_partition_limits();
    part_cfg_t   config_value;
    int unsigned no_alloc_before;
    start_test("partition_limits");
    config_value = part_cfg[1];
    config_value.min_lines = 16'd2;
    part_cfg[1] = config_value;
    config_value = part_cfg[2];
    config_value.max_lines = 16'd4;
    part_cfg[2] = config_value;
    config_value = part_cfg[0];
    config_value.way_mask = way_mask_t'(8'h0f);
    part_cfg[0] = config_value;

    // A partition at its minimum keeps its lines against another partition
    for (int unsigned tag = 1; tag <= 2; tag++) begin
      request_and_wait(1, kls_pkg::ReqReadShared, line_in_set(800, tag));
    end
    for (int unsigned tag = 3; tag <= 12; tag++) begin
      request_and_wait(3, kls_pkg::ReqReadShared, line_in_set(800, tag));
    end
    check(find_line(line_in_set(800, 1)) >= 0 && find_line(line_in_set(800, 2)) >= 0,
          "lines of a partition at its minimum were replaced by another partition");
    check(occupancy[1] == 16'd2, $sformatf("partition 1 holds %0d lines", occupancy[1]));

    // A partition at its maximum replaces only its own lines
    for (int unsigned index = 0; index < 4; index++) begin
      request_and_wait(2, kls_pkg::ReqReadShared, line_in_set(801 + index, 1));
    end
    check(occupancy[2] == 16'd4, $sformatf("partition 2 holds %0d lines, 4 expected", occupancy[2]
          ));
    no_alloc_before = no_allocs_seen;
    request_and_wait(2, kls_pkg::ReqReadShared, line_in_set(805, 1));
    check(no_allocs_seen == no_alloc_before + 1, "partition at its maximum took an invalid way");
    request_and_wait(2, kls_pkg::ReqReadShared, line_in_set(801, 2));
    check(find_line(line_in_set(801, 2)) >= 0 && find_line(line_in_set(801, 1)) < 0,
          "partition at its maximum did not replace its own line");
    check(occupancy[2] == 16'd4, $sformatf("partition 2 holds %0d lines, 4 expected", occupancy[2]
          ));

    // A way mask limits where a partition allocates
    for (int unsigned tag = 1; tag <= 6; tag++) begin
      int row;
      request_and_wait(0, kls_pkg::ReqReadShared, line_in_set(806, tag));
      row = find_line(line_in_set(806, tag));
      check(row >= 0 && row - 806 * Ways < 4, $sformatf(
            "partition with ways 0-3 allocated way %0d", row - 806 * Ways));
    end
    final_checks();
  endtask

  // WriteBacks pulled only after earlier requests and evictions of their line
  task automatic test_writeback_order();
    line_addr_t line;
    line_addr_t victim;
    line_addr_t lines[Ways];
    int unsigned events_before;
    int unsigned no_alloc_before;
    int unsigned no_alloc_events_before;
    start_test("writeback_order");

    // Send a WriteBack behind the same core's ReadUnique that waits for its CompAck
    line = line_in_set(900, 1);
    hold_compack[0] = 1'b1;
    send_request(0, kls_pkg::ReqReadUnique, line, 0);
    wait_answer(0, line, 5_000);
    core_write(0, line);
    send_request(0, kls_pkg::ReqWriteBack, line, 0);
    repeat (200) @(posedge clk);
    check(!wb_pulled.exists(key(0, line)),
          "WriteBack pulled while the ReadUnique of its line waits for its CompAck");
    release_compacks();
    wait_idle(20_000);
    check(find_line(line) >= 0 && event_tags[find_line(line)].dirty, "WriteBack data not written");

    // Send a WriteBack of a line another miss evicts, with the eviction snoop held back
    victim = line_in_set(901, 1);
    request_and_wait(1, kls_pkg::ReqReadUnique, victim);
    core_write(1, victim);
    hold_compack[2] = 1'b1;
    for (int unsigned way = 1; way < Ways; way++) begin
      send_request(2, kls_pkg::ReqReadShared, line_in_set(901, 1 + way), 0);
    end
    while (held_acks.size() < Ways - 1) begin
      @(posedge clk);
    end
    snoop_ready_percent = 0;
    send_request(3, kls_pkg::ReqReadShared, line_in_set(901, 20), 0);
    while (snoop_fifo.size() == 0) begin
      @(posedge clk);
    end
    send_request(1, kls_pkg::ReqWriteBack, victim, 0);
    repeat (200) @(posedge clk);
    check(!wb_pulled.exists(key(1, victim)),
          "WriteBack pulled while its line waits for an eviction snoop");
    snoop_ready_percent = 100;
    release_compacks();
    wait_idle(20_000);
    check(find_line(victim) < 0 && memory_line(victim) == reference_line(victim),
          "evicted line lost the data of its WriteBack");

    // Hold the pulled data of every way of a set, so a miss there allocates nothing
    for (int unsigned way = 0; way < Ways; way++) begin
      lines[way] = line_in_set(902, 1 + way);
      request_and_wait(4, kls_pkg::ReqReadUnique, lines[way]);
      core_write(4, lines[way]);
    end
    hold_wdata = 1'b1;
    for (int unsigned way = 0; way < Ways; way++) begin
      send_request(4, kls_pkg::ReqWriteBack, lines[way], 0);
    end
    while (wb_pulled.size() < Ways) begin
      @(posedge clk);
    end
    events_before = events_seen;
    no_alloc_before = no_allocs_seen;
    no_alloc_events_before = no_alloc_events;
    send_request(5, kls_pkg::ReqReadShared, line_in_set(902, 20), 0);
    wait_answer(5, line_in_set(902, 20), 5_000);
    check(no_allocs_seen == no_alloc_before + 1,
          "miss in a set of WriteBacks waiting for their data was allocated");
    check(events_seen == events_before, "no-allocate read reported a tag commit");
    check(no_alloc_events == no_alloc_events_before + 1, "no-allocate read reported no EvNoAlloc");
    hold_wdata = 1'b0;
    wait_idle(20_000);
    foreach (lines[way]) begin
      check(find_line(lines[way]) >= 0 && event_tags[find_line(lines[way])].dirty, $sformatf(
            "WriteBack of line %h not written", lines[way]));
    end
    final_checks();
  endtask

  // Hit flags of commits after snoops
  task automatic test_commit_flags();
    line_addr_t  line;
    int unsigned hits_before;
    int unsigned events_before;
    start_test("commit_flags");
    line = line_in_set(903, 1);
    request_and_wait(0, kls_pkg::ReqReadShared, line);
    for (int unsigned core = 1; core < 4; core++) begin
      hits_before   = hits_seen;
      events_before = events_seen;
      request_and_wait(core_t'(core), core == 2 ? kls_pkg::ReqReadUnique : kls_pkg::ReqReadShared,
                       line);
      check(hits_seen == hits_before + 1 && events_seen == events_before + 1, $sformatf(
            "read of core %0d after a snoop: %0d commits, %0d with hit",
            core,
            events_seen - events_before,
            hits_seen - hits_before
            ));
    end
    final_checks();
  endtask

  // CompAcks of the wrong kind end the wait and are reported
  task automatic test_bad_compack();
    part_cfg_t   config_value;
    int unsigned writes_before;
    int unsigned bad_acks;
    line_addr_t  line;
    start_test("bad_compack");
    config_value = part_cfg[3];
    config_value.way_mask = '0;
    part_cfg[3] = config_value;
    errors_expected = 4;
    repeat (4) @(posedge clk);

    // Answer a no-allocate DataUnique with a plain CompAck
    writes_before = memory_writes;
    wrong_compack[3] = 1'b1;
    request_and_wait(3, kls_pkg::ReqReadUnique, line_in_set(904, 1));
    check(memory_writes == writes_before, "plain CompAck of a no-allocate line wrote memory");

    // Answer a no-allocate DataShared, an allocating response and RspComp with CompAckData
    wrong_compack[7] = 1'b1;
    request_and_wait(7, kls_pkg::ReqReadShared, line_in_set(904, 2));
    line = line_in_set(904, 3);
    wrong_compack[0] = 1'b1;
    request_and_wait(0, kls_pkg::ReqReadShared, line);
    wrong_compack[0] = 1'b1;
    request_and_wait(0, kls_pkg::ReqCleanUnique, line);
    check(comp_seen == 1, "CleanUnique of the owner not answered RspComp");
    bad_acks = 0;
    foreach (error_log[index]) begin
      bad_acks += (error_log[index].code == kls_pkg::ErrBadAck) ? 1 : 0;
    end
    check(bad_acks == 4, $sformatf("%0d of 4 wrong CompAcks reported", bad_acks));

    // Serve the lines again
    core_write(0, line);
    request_and_wait(1, kls_pkg::ReqReadUnique, line);
    request_and_wait(3, kls_pkg::ReqReadUnique, line_in_set(904, 1));
    final_checks();
  endtask

  // Same-line link in the cycles around its predecessor's retirement, with every tracker busy
  task automatic test_link_race();
    int unsigned fillers;
    start_test("link_race");
    trace = $test$plusargs("trace_link");
    for (int unsigned core = 4; core < Cores; core++) begin
      hold_compack[core] = 1'b1;
    end
    fillers = Trackers - 3;
    for (int unsigned index = 0; index < fillers; index++) begin
      send_request(core_t'(4 + index % 4), kls_pkg::ReqReadShared, line_in_set(
                   950 + index % 32, 1 + index / 32), 0);
    end
    while (held_acks.size() < fillers) begin
      @(posedge clk);
    end

    // Land the first reader's CompAck -6 to 6 cycles from the second reader's admission
    for (int offset = -6; offset <= 6; offset++) begin
      line_addr_t hot;
      trk_t first;
      ack_t ack;
      longint unsigned start;
      hot = line_in_set(990, 20 + offset);
      hold_compack[0] = 1'b1;
      send_request(0, kls_pkg::ReqReadShared, hot, 0);
      while (held_acks.size() < fillers + 1) begin
        @(posedge clk);
      end
      first = held_acks.pop_back();
      hold_compack[0] = 1'b0;
      start = cycle + 10;
      send_request(1, kls_pkg::ReqReadShared, hot, start);
      send_request(2, kls_pkg::ReqReadUnique, hot, start);
      ack = '{
          due: start + longint'(offset),
          core: 0,
          trk: first,
          compack: 1'b1,
          data: 1'b0,
          line: '0
      };
      acks.push_back(ack);
      wait_answer(1, hot, 3_000);
      wait_answer(2, hot, 3_000);
    end
    release_compacks();
    wait_idle(20_000);
    final_checks();
  endtask

  // Run every test, or the one named by +test=NAME
  string only_test;
  int unsigned tests_run;

  function automatic bit selected(string name);
    if (only_test != "" && only_test != name) begin
      return 1'b0;
    end
    tests_run++;
    return 1'b1;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", only_test)) begin
      only_test = "";
    end
    rng_state = $urandom();
    if (rng_state == 0) begin
      rng_state = 32'h2545_f491;
    end
    if (selected("hit_stream")) test_hit_stream();
    if (selected("miss_fill")) test_miss_fill();
    if (selected("streaming")) test_streaming();
    if (selected("owned_read")) test_owned_read();
    if (selected("upgrade")) test_upgrade();
    if (selected("stale_writeback")) test_stale_writeback();
    if (selected("writeback_order")) test_writeback_order();
    if (selected("commit_flags")) test_commit_flags();
    if (selected("bad_compack")) test_bad_compack();
    if (selected("link_race")) test_link_race();
    if (selected("same_set")) test_same_set();
    if (selected("all_held")) test_all_held();
    if (selected("resource_sleeps")) test_resource_sleeps();
    if (selected("errors")) test_errors();
    if (selected("replacement")) test_replacement();
    if (selected("partition_limits")) test_partition_limits();
    if (selected("reset_in_traffic")) test_reset_in_traffic();
    if (selected("random_conflict")) test_random("random_conflict", 96, 4, 20_000, 10);
    if (selected("random_wide")) test_random("random_wide", 3072, 256, 20_000, 20);
    if (selected("forward")) test_forward();
    if (selected("random_slow_writes")) test_random("random_slow_writes", 96, 4, 20_000, 10, 300);
    if (selected("pool_draw")) test_pool_draw();
    if (selected("pool_upgrade")) test_pool_upgrade();
    if (selected("pool_evict")) test_pool_evict();
    if (selected("pool_errors")) test_pool_errors();
    if (selected("pool_victim")) test_pool_victim();
    if (selected("random_pool")) test_random("random_pool", 96, 4, 20_000, 10, 6, 6);
    if (selected("random_pool_wide")) test_random("random_pool_wide", 1024, 64, 20_000, 20, 6, 40);
    check(tests_run != 0, $sformatf("no test is named %s", only_test));
    if (errors == 0) begin
      $display("tb_core: PASS");
    end else begin
      $display("tb_core: FAIL (%0d errors)", errors);
      $fatal(1, "tb_core: FAIL");
    end
    $finish;
  end

  // Stop a run that does not finish
  initial begin
    while (cycle < Watchdog) begin
      @(posedge clk);
    end
    $error("tb_core: watchdog expired at cycle %0d", cycle);
    $fatal(1, "tb_core: FAIL (watchdog)");
  end

endmodule
