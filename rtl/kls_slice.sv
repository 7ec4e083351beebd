// Cache slice
`include "kls_types.svh"

module kls_slice #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type core_req_t = logic,
    parameter type core_wdata_t = logic,
    parameter type core_rsp_t = logic,
    parameter type core_data_t = logic,
    parameter type snp_req_t = logic,
    parameter type snp_ack_t = logic,
    parameter type io_req_t = logic,
    parameter type io_wdata_t = logic,
    parameter type io_rsp_t = logic,
    parameter type axi_aw_t = logic,
    parameter type axi_w_t = logic,
    parameter type axi_b_t = logic,
    parameter type axi_ar_t = logic,
    parameter type axi_r_t = logic,
    parameter type event_t = logic,
    parameter type part_cfg_t = logic,
    parameter type admit_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration and status
    input  logic                                           enable_i,
    input  part_cfg_t                                      part_cfg_i       [Cfg.partitions],
    output logic                                           init_done_o,
    output logic                [Cfg.partitions-1:0][15:0] occupancy_o,
    output logic                [Cfg.partitions-1:0][10:0] pool_used_o,
    input  logic                                           maint_valid_i,
    input  kls_pkg::maint_cmd_t                            maint_cmd_i,
    output logic                                           maint_ready_o,
    output logic                                           maint_rsp_valid_o,
    output logic                [              63:0]       maint_rsp_data_o,

    // Suspect table
    input  logic [ 3:0] suspect_index_i,
    output logic [31:0] suspect_entry_o,
    output logic [15:0] suspect_drops_o,

    // Core channels
    input  logic                             core_req_valid_i,
    input  core_req_t                        core_req_i,
    output logic        [Cfg.partitions-1:0] core_req_ready_o,
    input  logic                             core_wdata_valid_i,
    input  core_wdata_t                      core_wdata_i,
    output logic                             core_wdata_ready_o,
    output logic                             core_rsp_valid_o,
    output core_rsp_t                        core_rsp_o,
    input  logic                             core_rsp_ready_i,
    output logic                             core_data_valid_o,
    output core_data_t                       core_data_o,
    input  logic                             core_data_ready_i,

    // Snoop channels
    output logic     snp_valid_o,
    output snp_req_t snp_o,
    input  logic     snp_ready_i,
    input  logic     snp_ack_valid_i,
    input  snp_ack_t snp_ack_i,

    // I/O channels
    input  logic                           io_req_valid_i,
    input  io_req_t                        io_req_i,
    output logic      [Cfg.partitions-1:0] io_req_ready_o,
    input  logic                           io_wdata_valid_i,
    input  io_wdata_t                      io_wdata_i,
    output logic                           io_wdata_ready_o,
    output logic                           io_rsp_valid_o,
    output io_rsp_t                        io_rsp_o,
    input  logic                           io_rsp_ready_i,

    // Memory
    output logic    axi_aw_valid_o,
    output axi_aw_t axi_aw_o,
    input  logic    axi_aw_ready_i,
    output logic    axi_w_valid_o,
    output axi_w_t  axi_w_o,
    input  logic    axi_w_ready_i,
    input  logic    axi_b_valid_i,
    input  axi_b_t  axi_b_i,
    output logic    axi_b_ready_o,
    output logic    axi_ar_valid_o,
    output axi_ar_t axi_ar_o,
    input  logic    axi_ar_ready_i,
    input  logic    axi_r_valid_i,
    input  axi_r_t  axi_r_i,
    output logic    axi_r_ready_o,

    // Events
    output logic                               event_valid_o,
    output event_t                             event_o,
    output logic   [kls_pkg::ErrDropWidth-1:0] error_dropped_o
);

  `KLS_SLICE_TYPES(Cfg)

  // Ingress and admission
  logic free_valid;
  trk_t free_tracker;
  logic admit_valid;
  admit_t admit;
  logic retire_valid;
  part_t retire_part;
  logic ingress_error_valid;
  kls_pkg::err_e ingress_error;
  part_vec_t pool_available;
  logic [1:0] snp_held;

  // Initialization
  logic init_valid;
  set_t init_set;
  logic init_ready;

  // Maintenance commands between the queue and the sequencer
  logic maint_run_valid;
  kls_pkg::maint_cmd_t maint_run_cmd;
  logic maint_run_ready;
  logic maint_done_valid;
  logic [63:0] maint_done_data;
  logic maint_busy;

  // Suspect table and its deletion requests
  logic suspect_del_ready;
  logic suspect_del_valid;
  set_t suspect_del_set;
  way_t suspect_del_way;
  logic suspect_done;
  set_t suspect_done_set;
  way_t suspect_done_way;
  logic suspect_overflow;
  set_t suspect_overflow_set;
  way_t suspect_overflow_way;
  logic suspect_entry_valid;
  set_t suspect_entry_set;
  way_t suspect_entry_way;
  logic [1:0] suspect_entry_count;
  logic suspect_entry_requested;
  logic [4:0] suspect_entry_stamp;

  logic init_done;
  logic init_done_q;

  // Data array
  logic da_req;
  logic da_we;
  logic [kls_pkg::set_width(Cfg)+kls_pkg::way_width(Cfg)-1:0] da_row;
  line_t da_wdata;
  line_t da_rdata;
  logic da_corrected;
  poison_t da_uncorrectable;

  // Line buffers
  trk_t lb_pipe_trk;
  line_t lb_pipe_data;
  poison_t lb_pipe_poison;
  logic lb_wdata_valid;
  trk_t lb_wdata_trk;
  line_t lb_wdata;
  poison_t lb_wpoison;
  trk_t lb_out_trk;
  line_t lb_out_data;
  poison_t lb_out_poison;
  trk_t lb_wb_trk;
  line_t lb_wb_data;
  poison_t lb_wb_poison;
  logic lb_ack_valid;
  trk_t lb_ack_trk;
  line_t lb_ack_data;
  poison_t lb_ack_poison;

  // Data buffer
  localparam int unsigned BufSlots = Cfg.trackers + Cfg.wb_entries;
  localparam int unsigned BufSlotWidth = kls_pkg::clog2_min1(BufSlots);

  typedef logic [BufSlotWidth-1:0] buf_slot_t;

  logic buf_rd_valid;
  wb_idx_t buf_rd_idx;
  logic [Cfg.wb_entries-1:0] buf_busy;
  logic [BufSlots-1:0] buf_slot_busy;
  line_t buf_rd_data;
  poison_t buf_rd_poison;
  logic buf_rd_used;
  line_t fwd_line;
  poison_t fwd_line_poison;
  logic line_avail;
  logic line_avail2;
  logic line_reserve;
  logic wb_lb_reserve;
  logic w_rd_valid;
  wb_idx_t w_rd_idx;
  logic w_rd_ready;
  logic w_beat_valid;
  beat_t w_beat_data;
  logic w_beat_poison;
  logic w_beat_last;
  logic w_beat_ready;
  logic buf_error_valid;
  logic buf_error_uncorrectable;
  buf_slot_t buf_error_slot;
  logic [1:0] buf_error_reader;

  logic [kls_pkg::BeatsPerLine-1:0] buf_rbeat_ready;
  logic [kls_pkg::BeatsPerLine-1:0] buf_iobeat_ready;
  logic buf_cline_ready;
  poison_t buf_rd_stored;
  logic buf_core_rd_ready;
  logic buf_core_valid;
  line_t buf_core_data;
  poison_t buf_core_poison;
  logic buf_io_rd_ready;
  logic buf_io_valid;
  beat_t buf_io_data;
  logic [1:0] buf_io_index;
  logic buf_io_poison;
  logic buf_io_last;
  logic unused_buffer;

  // Memory port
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
  logic wb_ack_valid;
  wb_idx_t wb_ack_idx;
  line_t wb_ack_data;
  poison_t wb_ack_poison;
  logic wb_commit_valid;
  wb_idx_t wb_commit_idx;
  logic wb_commit_write;
  logic wb_freed;
  logic [Cfg.wb_entries-1:0] wb_free;
  line_addr_t cmp_addr;
  logic cmp_wb_hit;
  wb_idx_t cmp_wb_idx;
  pw_vec_t cmp_pw_vec;
  logic [Cfg.wb_entries-1:0] wb_ack_seen;
  logic pw_done_valid;
  pw_idx_t pw_done_idx;
  logic mem_error_valid;
  kls_pkg::err_e mem_error;

  // Snoops and acks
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
  logic dir_error_valid;
  kls_pkg::err_e dir_error;

  // Responses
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

  // Events and errors
  logic core_event_valid;
  event_t core_event;
  logic ack_error_valid;
  kls_pkg::err_e ack_error;
  logic tag_error_valid;
  kls_pkg::err_e tag_error;
  way_t tag_error_way;
  logic data_error_valid;
  kls_pkg::err_e data_error;
  way_t data_error_way;
  set_t pipe_error_set;
  logic pool_error_valid;
  kls_pkg::err_e pool_error;
  set_t pool_error_set;
  way_t pool_error_way;
  logic core_wdata_ready;

  // I/O path
  logic lb_io_valid;
  trk_t lb_io_trk;
  line_t lb_io_data;
  poison_t lb_io_poison;
  trk_vec_t io_pull_open;
  trk_vec_t io_comp_open;
  trk_vec_t io_send_open;
  trk_vec_t io_wdata_open;
  txn_t [Cfg.trackers-1:0] trk_txn;
  trk_vec_t io_pull_mask;
  trk_vec_t io_comp_mask;
  trk_vec_t io_send_mask;
  trk_vec_t io_wdata_mask;
  logic iobeat_valid;
  trk_t iobeat_trk;
  logic [1:0] iobeat_index;
  beat_t iobeat_data;
  logic iobeat_poison;
  trk_t lb_iorsp_trk;
  line_t lb_iorsp_data;
  poison_t lb_iorsp_poison;
  logic io_wdata_ready;
  logic io_wdata_error_valid;
  kls_pkg::err_e io_wdata_error;
  logic core_wdata_error_valid;
  kls_pkg::err_e core_wdata_error;

  // Ingress
  kls_ingress #(
      .Cfg       (Cfg),
      .core_req_t(core_req_t),
      .io_req_t  (io_req_t),
      .part_cfg_t(part_cfg_t),
      .admit_t   (admit_t)
  ) u_ingress (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .core_req_valid_i(core_req_valid_i),
      .core_req_i      (core_req_i),
      .core_req_ready_o(core_req_ready_o),
      .io_req_valid_i  (io_req_valid_i),
      .io_req_i        (io_req_i),
      .io_req_ready_o  (io_req_ready_o),
      .enable_i        (enable_i),
      .init_done_i     (init_done),
      .part_cfg_i      (part_cfg_i),
      .free_valid_i    (free_valid),
      .free_tracker_i  (free_tracker),
      .maint_busy_i    (maint_busy),
      .pool_available_i(pool_available),
      .admit_valid_o   (admit_valid),
      .admit_o         (admit),
      .retire_valid_i  (retire_valid),
      .retire_part_i   (retire_part),
      .error_valid_o   (ingress_error_valid),
      .error_o         (ingress_error)
  );

  // Trackers and tag pipeline
  kls_core #(
      .Cfg         (Cfg),
      .core_wdata_t(core_wdata_t),
      .event_t     (event_t),
      .part_cfg_t  (part_cfg_t),
      .admit_t     (admit_t)
  ) u_core (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_i           (enable_i),
      .part_cfg_i         (part_cfg_i),
      .occupancy_o        (occupancy_o),
      .pool_used_o        (pool_used_o),
      .pool_available_o   (pool_available),
      .snp_held_o         (snp_held),
      .free_valid_o       (free_valid),
      .free_tracker_o     (free_tracker),
      .admit_valid_i      (admit_valid),
      .admit_i            (admit),
      .retire_valid_o     (retire_valid),
      .retire_part_o      (retire_part),
      .init_valid_i       (init_valid),
      .init_set_i         (init_set),
      .init_ready_o       (init_ready),
      .init_done_i        (init_done),
      .maint_cmd_valid_i  (maint_run_valid),
      .maint_cmd_i        (maint_run_cmd),
      .maint_cmd_ready_o  (maint_run_ready),
      .maint_done_valid_o (maint_done_valid),
      .maint_done_data_o  (maint_done_data),
      .maint_busy_o       (maint_busy),
      .suspect_valid_i    (suspect_del_valid),
      .suspect_set_i      (suspect_del_set),
      .suspect_way_i      (suspect_del_way),
      .suspect_ready_o    (suspect_del_ready),
      .suspect_done_o     (suspect_done),
      .suspect_done_set_o (suspect_done_set),
      .suspect_done_way_o (suspect_done_way),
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
      .lb_io_valid_o      (lb_io_valid),
      .lb_io_trk_o        (lb_io_trk),
      .lb_io_data_o       (lb_io_data),
      .lb_io_poison_o     (lb_io_poison),
      .io_pull_open_o     (io_pull_open),
      .io_comp_open_o     (io_comp_open),
      .io_send_open_o     (io_send_open),
      .io_wdata_open_o    (io_wdata_open),
      .txn_o              (trk_txn),
      .io_pull_mask_i     (io_pull_mask),
      .io_comp_mask_i     (io_comp_mask),
      .io_send_mask_i     (io_send_mask),
      .io_wdata_mask_i    (io_wdata_mask),
      .core_wdata_valid_i (core_wdata_valid_i),
      .core_wdata_i       (core_wdata_i),
      .core_wdata_ready_o (core_wdata_ready),
      .mem_rd_valid_o     (mem_rd_valid),
      .mem_rd_trk_o       (mem_rd_trk),
      .mem_rd_addr_o      (mem_rd_addr),
      .mem_rd_fwd_o       (mem_rd_fwd),
      .fwd_done_valid_i   (fwd_done_valid),
      .fwd_done_trk_i     (fwd_done_trk),
      .mem_rd_done_valid_i(mem_rd_done_valid),
      .mem_rd_done_trk_i  (mem_rd_done_trk),
      .mem_rd_done_error_i(mem_rd_done_error),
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
      .buf_busy_i         (buf_busy),
      .buf_rd_data_i      (buf_rd_data),
      .buf_rd_poison_i    (buf_rd_poison),
      .buf_rd_used_o      (buf_rd_used),
      .fwd_line_o         (fwd_line),
      .fwd_line_poison_o  (fwd_line_poison),
      .line_avail_i       (line_avail),
      .line_avail2_i      (line_avail2),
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
      .event_valid_o      (core_event_valid),
      .event_o            (core_event),
      .wdata_error_valid_o(core_wdata_error_valid),
      .wdata_error_o      (core_wdata_error),
      .ack_error_valid_o  (ack_error_valid),
      .ack_error_o        (ack_error),
      .tag_error_valid_o  (tag_error_valid),
      .tag_error_o        (tag_error),
      .tag_error_way_o    (tag_error_way),
      .data_error_valid_o (data_error_valid),
      .data_error_o       (data_error),
      .data_error_way_o   (data_error_way),
      .error_set_o        (pipe_error_set),
      .pool_error_valid_o (pool_error_valid),
      .pool_error_o       (pool_error),
      .pool_error_set_o   (pool_error_set),
      .pool_error_way_o   (pool_error_way)
  );

  // Data array
  kls_data_array #(
      .Cfg(Cfg)
  ) u_data_array (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_i          (da_req),
      .we_i           (da_we),
      .row_i          (da_row),
      .wdata_i        (da_wdata),
      .rdata_o        (da_rdata),
      .corrected_o    (da_corrected),
      .uncorrectable_o(da_uncorrectable),
      .error_row_o    ()
  );

  // Line buffers
  kls_line_buf #(
      .Cfg(Cfg)
  ) u_line_buf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rbeat_valid_i  (rbeat_valid),
      .rbeat_trk_i    (rbeat_trk),
      .rbeat_index_i  (rbeat_index),
      .rbeat_data_i   (rbeat_data),
      .rbeat_poison_i (rbeat_poison),
      .wdata_valid_i  (lb_wdata_valid),
      .wdata_trk_i    (lb_wdata_trk),
      .wdata_i        (lb_wdata),
      .wpoison_i      (lb_wpoison),
      .ack_valid_i    (lb_ack_valid),
      .ack_trk_i      (lb_ack_trk),
      .ack_data_i     (lb_ack_data),
      .ack_poison_i   (lb_ack_poison),
      .fwd_valid_i    (fwd_valid),
      .fwd_trk_i      (fwd_trk),
      .fwd_data_i     (fwd_data),
      .fwd_poison_i   (fwd_poison),
      .iobeat_valid_i (iobeat_valid),
      .iobeat_trk_i   (iobeat_trk),
      .iobeat_index_i (iobeat_index),
      .iobeat_data_i  (iobeat_data),
      .iobeat_poison_i(iobeat_poison),
      .ioline_valid_i (lb_io_valid),
      .ioline_trk_i   (lb_io_trk),
      .ioline_data_i  (lb_io_data),
      .ioline_poison_i(lb_io_poison),
      .pipe_trk_i     (lb_pipe_trk),
      .pipe_data_o    (lb_pipe_data),
      .pipe_poison_o  (lb_pipe_poison),
      .out_trk_i      (lb_out_trk),
      .out_data_o     (lb_out_data),
      .out_poison_o   (lb_out_poison),
      .wb_trk_i       (lb_wb_trk),
      .wb_data_o      (lb_wb_data),
      .wb_poison_o    (lb_wb_poison),
      .io_trk_i       (lb_iorsp_trk),
      .io_data_o      (lb_iorsp_data),
      .io_poison_o    (lb_iorsp_poison)
  );

  // I/O write data
  kls_io_wdata #(
      .Cfg       (Cfg),
      .io_wdata_t(io_wdata_t)
  ) u_io_wdata (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .io_wdata_valid_i(io_wdata_valid_i && init_done),
      .io_wdata_i      (io_wdata_i),
      .io_wdata_ready_o(io_wdata_ready),
      .open_i          (io_wdata_open),
      .done_mask_o     (io_wdata_mask),
      .lb_valid_o      (iobeat_valid),
      .lb_trk_o        (iobeat_trk),
      .lb_index_o      (iobeat_index),
      .lb_data_o       (iobeat_data),
      .lb_poison_o     (iobeat_poison),
      .error_valid_o   (io_wdata_error_valid),
      .error_o         (io_wdata_error)
  );

  // I/O responses
  kls_io_rsp #(
      .Cfg     (Cfg),
      .io_rsp_t(io_rsp_t)
  ) u_io_rsp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pull_open_i   (io_pull_open),
      .comp_open_i   (io_comp_open),
      .send_open_i   (io_send_open),
      .txn_i         (trk_txn),
      .pull_mask_o   (io_pull_mask),
      .comp_mask_o   (io_comp_mask),
      .send_mask_o   (io_send_mask),
      .lb_trk_o      (lb_iorsp_trk),
      .lb_data_i     (lb_iorsp_data),
      .lb_poison_i   (lb_iorsp_poison),
      .io_rsp_valid_o(io_rsp_valid_o),
      .io_rsp_o      (io_rsp_o),
      .io_rsp_ready_i(io_rsp_ready_i)
  );

  // Memory port
  kls_mem_port #(
      .Cfg     (Cfg),
      .axi_aw_t(axi_aw_t),
      .axi_w_t (axi_w_t),
      .axi_b_t (axi_b_t),
      .axi_ar_t(axi_ar_t),
      .axi_r_t (axi_r_t)
  ) u_mem_port (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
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
      .wb_free_o          (wb_free),
      .cmp_addr_i         (cmp_addr),
      .cmp_wb_hit_o       (cmp_wb_hit),
      .cmp_wb_idx_o       (cmp_wb_idx),
      .cmp_pw_vec_o       (cmp_pw_vec),
      .fwd_line_i         (fwd_line),
      .fwd_line_poison_i  (fwd_line_poison),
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
      .axi_aw_valid_o     (axi_aw_valid_o),
      .axi_aw_o           (axi_aw_o),
      .axi_aw_ready_i     (axi_aw_ready_i),
      .axi_w_valid_o      (axi_w_valid_o),
      .axi_w_o            (axi_w_o),
      .axi_w_ready_i      (axi_w_ready_i),
      .axi_b_valid_i      (axi_b_valid_i),
      .axi_b_i            (axi_b_i),
      .axi_b_ready_o      (axi_b_ready_o),
      .axi_ar_valid_o     (axi_ar_valid_o),
      .axi_ar_o           (axi_ar_o),
      .axi_ar_ready_i     (axi_ar_ready_i),
      .axi_r_valid_i      (axi_r_valid_i),
      .axi_r_i            (axi_r_i),
      .axi_r_ready_o      (axi_r_ready_o),
      .error_valid_o      (mem_error_valid),
      .error_o            (mem_error)
  );

  // Data buffer for the writeback entries
  // An entry's slot follows the trackers' slots. A victim line that comes after the entry's ack
  // data is dropped and gives its line-queue place back.
  function automatic buf_slot_t entry_slot(wb_idx_t index);
    return buf_slot_t'(Cfg.trackers) + buf_slot_t'(index);
  endfunction

  logic victim_dropped;

  assign victim_dropped = wb_fill_valid && wb_ack_seen[wb_fill_idx];
  assign buf_busy = buf_slot_busy[BufSlots-1:Cfg.trackers];
  assign lb_wb_trk = wb_lb_trk;

  kls_data_buf #(
      .Cfg(Cfg)
  ) u_data_buf (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .rbeat_valid_i        (1'b0),
      .rbeat_slot_i         ('0),
      .rbeat_index_i        ('0),
      .rbeat_data_i         ('0),
      .rbeat_poison_i       (1'b0),
      .rbeat_ready_o        (buf_rbeat_ready),
      .iobeat_valid_i       (1'b0),
      .iobeat_slot_i        ('0),
      .iobeat_index_i       ('0),
      .iobeat_data_i        ('0),
      .iobeat_poison_i      (1'b0),
      .iobeat_ready_o       (buf_iobeat_ready),
      .cline_valid_i        (1'b0),
      .cline_slot_i         ('0),
      .cline_data_i         ('0),
      .cline_poison_i       ('0),
      .cline_ready_o        (buf_cline_ready),
      .line_avail_o         (line_avail),
      .line_avail2_o        (line_avail2),
      .line_reserve_i       (2'(line_reserve) + 2'(wb_lb_reserve)),
      .line_release_i       (victim_dropped),
      .pline_valid_i        (wb_fill_valid && !victim_dropped),
      .pline_slot_i         (entry_slot(wb_fill_idx)),
      .pline_data_i         (wb_fill_data),
      .pline_poison_i       (wb_fill_poison),
      .fline_valid_i        (wb_lb_valid),
      .fline_slot_i         (entry_slot(wb_lb_idx)),
      .fline_data_i         (lb_wb_data),
      .fline_poison_i       (lb_wb_poison),
      .aline_valid_i        (wb_ack_valid),
      .aline_slot_i         (entry_slot(wb_ack_idx)),
      .aline_data_i         (wb_ack_data),
      .aline_poison_i       (wb_ack_poison),
      .slot_busy_o          (buf_slot_busy),
      .pipe_rd_valid_i      (buf_rd_valid),
      .pipe_rd_slot_i       (entry_slot(buf_rd_idx)),
      .pipe_rd_stored_o     (buf_rd_stored),
      .pipe_rd_data_o       (buf_rd_data),
      .pipe_rd_poison_o     (buf_rd_poison),
      .pipe_rd_used_i       (buf_rd_used),
      .core_rd_valid_i      (1'b0),
      .core_rd_slot_i       ('0),
      .core_rd_ready_o      (buf_core_rd_ready),
      .core_out_valid_o     (buf_core_valid),
      .core_out_data_o      (buf_core_data),
      .core_out_poison_o    (buf_core_poison),
      .core_out_ready_i     (1'b0),
      .w_rd_valid_i         (w_rd_valid),
      .w_rd_slot_i          (entry_slot(w_rd_idx)),
      .w_rd_ready_o         (w_rd_ready),
      .w_out_valid_o        (w_beat_valid),
      .w_out_data_o         (w_beat_data),
      .w_out_poison_o       (w_beat_poison),
      .w_out_last_o         (w_beat_last),
      .w_out_ready_i        (w_beat_ready),
      .io_rd_valid_i        (1'b0),
      .io_rd_slot_i         ('0),
      .io_rd_ready_o        (buf_io_rd_ready),
      .io_out_valid_o       (buf_io_valid),
      .io_out_data_o        (buf_io_data),
      .io_out_index_o       (buf_io_index),
      .io_out_poison_o      (buf_io_poison),
      .io_out_last_o        (buf_io_last),
      .io_out_ready_i       (1'b0),
      .error_valid_o        (buf_error_valid),
      .error_uncorrectable_o(buf_error_uncorrectable),
      .error_slot_o         (buf_error_slot),
      .error_reader_o       (buf_error_reader)
  );

  // The trackers' slots are not connected yet
  assign unused_buffer = ^{
    buf_slot_busy[Cfg.trackers-1:0],
    buf_rbeat_ready,
    buf_iobeat_ready,
    buf_cline_ready,
    buf_rd_stored,
    buf_core_rd_ready,
    buf_core_valid,
    buf_core_data,
    buf_core_poison,
    buf_io_rd_ready,
    buf_io_valid,
    buf_io_data,
    buf_io_index,
    buf_io_poison,
    buf_io_last
  };

  // Snoops and acks
  kls_directory #(
      .Cfg      (Cfg),
      .snp_req_t(snp_req_t),
      .snp_ack_t(snp_ack_t)
  ) u_directory (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .snp_avail_o       (snp_avail),
      .snp_held_i        (snp_held),
      .snp_send_valid_i  (snp_send_valid),
      .snp_send_op_i     (snp_send_op),
      .snp_send_addr_i   (snp_send_addr),
      .snp_send_targets_i(snp_send_targets),
      .snp_send_owner_i  (snp_send_owner),
      .snp_send_trk_i    (snp_send_trk),
      .snp_send_to_wb_i  (snp_send_to_wb),
      .snp_send_wb_idx_i (snp_send_wb_idx),
      .acks_done_valid_o (acks_done_valid),
      .acks_done_trk_o   (acks_done_trk),
      .acks_done_data_o  (acks_done_data),
      .compack_valid_o   (compack_valid),
      .compack_trk_o     (compack_trk),
      .compack_data_o    (compack_data),
      .compack_expected_i(compack_expected),
      .snp_valid_o       (snp_valid_o),
      .snp_o             (snp_o),
      .snp_ready_i       (snp_ready_i),
      .snp_ack_valid_i   (snp_ack_valid_i),
      .snp_ack_i         (snp_ack_i),
      .lb_ack_valid_o    (lb_ack_valid),
      .lb_ack_trk_o      (lb_ack_trk),
      .lb_ack_data_o     (lb_ack_data),
      .lb_ack_poison_o   (lb_ack_poison),
      .wb_ack_valid_o    (wb_ack_valid),
      .wb_ack_idx_o      (wb_ack_idx),
      .wb_ack_data_o     (wb_ack_data),
      .wb_ack_poison_o   (wb_ack_poison),
      .error_valid_o     (dir_error_valid),
      .error_o           (dir_error)
  );

  // Core responses and data
  kls_rsp_out #(
      .Cfg        (Cfg),
      .core_rsp_t (core_rsp_t),
      .core_data_t(core_data_t)
  ) u_rsp_out (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .data_avail_o     (data_avail),
      .rsp_avail_o      (rsp_avail),
      .data_reserve_i   (data_reserve),
      .rsp_reserve_i    (rsp_reserve),
      .hit_valid_i      (hit_valid),
      .hit_resp_i       (hit_resp),
      .hit_no_alloc_i   (hit_no_alloc),
      .hit_core_i       (hit_core),
      .hit_txn_i        (hit_txn),
      .hit_trk_i        (hit_trk),
      .hit_data_i       (hit_data),
      .hit_poison_i     (hit_poison),
      .rsp_valid_i      (rsp_valid),
      .rsp_type_i       (rsp_type),
      .rsp_core_i       (rsp_core),
      .rsp_txn_i        (rsp_txn),
      .rsp_trk_i        (rsp_trk),
      .pull_valid_i     (pull_valid),
      .pull_core_i      (pull_core),
      .pull_txn_i       (pull_txn),
      .pull_trk_i       (pull_trk),
      .pull_ready_o     (pull_ready),
      .miss_valid_i     (miss_valid),
      .miss_resp_i      (miss_resp),
      .miss_no_alloc_i  (miss_no_alloc),
      .miss_core_i      (miss_core),
      .miss_txn_i       (miss_txn),
      .miss_trk_i       (miss_trk),
      .miss_ready_o     (miss_ready),
      .lb_trk_o         (lb_out_trk),
      .lb_data_i        (lb_out_data),
      .lb_poison_i      (lb_out_poison),
      .core_rsp_valid_o (core_rsp_valid_o),
      .core_rsp_o       (core_rsp_o),
      .core_rsp_ready_i (core_rsp_ready_i),
      .core_data_valid_o(core_data_valid_o),
      .core_data_o      (core_data_o),
      .core_data_ready_i(core_data_ready_i)
  );

  // Initialization and maintenance
  kls_delete #(
      .Cfg(Cfg)
  ) u_delete (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_valid_o     (init_valid),
      .init_set_o       (init_set),
      .init_ready_i     (init_ready),
      .init_done_o      (init_done),
      .maint_valid_i    (maint_valid_i),
      .maint_cmd_i      (maint_cmd_i),
      .maint_ready_o    (maint_ready_o),
      .maint_rsp_valid_o(maint_rsp_valid_o),
      .maint_rsp_data_o (maint_rsp_data_o),
      .run_valid_o      (maint_run_valid),
      .run_cmd_o        (maint_run_cmd),
      .run_ready_i      (maint_run_ready),
      .run_done_valid_i (maint_done_valid),
      .run_done_data_i  (maint_done_data)
  );

  assign init_done_o = init_done;
  assign core_wdata_ready_o = core_wdata_ready & init_done;

  assign io_wdata_ready_o = io_wdata_ready & init_done;

  // Queue the error reports of every unit
  typedef struct packed {
    kls_pkg::err_e code;
    set_t          set;
    way_t          way;
  } error_report_t;

  localparam int unsigned ErrorSources = kls_pkg::ErrSources;
  localparam int unsigned ErrorDepth = 8;

  logic          [ErrorSources-1:0] error_valid;
  error_report_t [ErrorSources-1:0] error_report;
  logic                             queued_error_valid;
  error_report_t                    queued_error;

  // Place each unit's report at its source
  always_comb begin
    error_valid = '0;
    error_report = '0;

    error_valid[kls_pkg::ErrSourceTag] = tag_error_valid;
    error_report[kls_pkg::ErrSourceTag] = '{tag_error, pipe_error_set, tag_error_way};

    error_valid[kls_pkg::ErrSourceData] = data_error_valid;
    error_report[kls_pkg::ErrSourceData] = '{data_error, pipe_error_set, data_error_way};

    error_valid[kls_pkg::ErrSourceCoreWriteData] = core_wdata_error_valid;
    error_report[kls_pkg::ErrSourceCoreWriteData] = '{core_wdata_error, '0, '0};

    error_valid[kls_pkg::ErrSourceIoWriteData] = io_wdata_error_valid;
    error_report[kls_pkg::ErrSourceIoWriteData] = '{io_wdata_error, '0, '0};

    error_valid[kls_pkg::ErrSourceAck] = ack_error_valid;
    error_report[kls_pkg::ErrSourceAck] = '{ack_error, '0, '0};

    error_valid[kls_pkg::ErrSourceDirectory] = dir_error_valid;
    error_report[kls_pkg::ErrSourceDirectory] = '{dir_error, '0, '0};

    error_valid[kls_pkg::ErrSourceMemory] = mem_error_valid;
    error_report[kls_pkg::ErrSourceMemory] = '{mem_error, '0, '0};

    error_valid[kls_pkg::ErrSourceIngress] = ingress_error_valid;
    error_report[kls_pkg::ErrSourceIngress] = '{ingress_error, '0, '0};

    error_valid[kls_pkg::ErrSourcePool] = pool_error_valid;
    error_report[kls_pkg::ErrSourcePool] = '{pool_error, pool_error_set, pool_error_way};

    // Offer the first report that the table dropped in the cycle
    error_valid[kls_pkg::ErrSourceSuspectFull] = suspect_overflow;
    error_report[kls_pkg::ErrSourceSuspectFull] = '{
        kls_pkg::ErrSuspectFull,
        suspect_overflow_set,
        suspect_overflow_way
    };

    // Give the buffer slot as the set and the reader as the way
    error_valid[kls_pkg::ErrSourceBuffer] = buf_error_valid;
    error_report[kls_pkg::ErrSourceBuffer] = '{
        buf_error_uncorrectable ? kls_pkg::ErrBufPoisoned : kls_pkg::ErrBufCorrected,
        set_t'(buf_error_slot),
        way_t'(buf_error_reader)
    };

    error_valid[kls_pkg::ErrSourceSuspectDelete] = suspect_done;
    error_report[kls_pkg::ErrSourceSuspectDelete] = '{
        kls_pkg::ErrSuspectDelete,
        suspect_done_set,
        suspect_done_way
    };
  end

  kls_err_queue #(
      .report_t(error_report_t),
      .Sources (ErrorSources),
      .Depth   (ErrorDepth)
  ) u_err_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .report_valid_i(error_valid),
      .report_i      (error_report),
      .valid_o       (queued_error_valid),
      .report_o      (queued_error),
      .dropped_o     (error_dropped_o)
  );

  // Record corrected tag, data and pool errors in the suspect table ahead of the queue
  // The reports are registered first, because the data error arrives late from the data array's
  // decoders. The table takes them in the queue's order, so it counts those the queue drops too.
  localparam int unsigned SuspectPorts = 3;

  logic [SuspectPorts-1:0] suspect_valid_q;
  set_t [SuspectPorts-1:0] suspect_set_q;
  way_t [SuspectPorts-1:0] suspect_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      suspect_valid_q <= '0;
      suspect_set_q   <= '0;
      suspect_way_q   <= '0;
    end else begin
      suspect_valid_q <= {
        pool_error_valid && pool_error == kls_pkg::ErrPoolCorrected,
        data_error_valid && data_error == kls_pkg::ErrDataCorrected,
        tag_error_valid && tag_error == kls_pkg::ErrTagCorrected
      };
      suspect_set_q <= {pool_error_set, pipe_error_set, pipe_error_set};
      suspect_way_q <= {pool_error_way, data_error_way, tag_error_way};
    end
  end

  kls_suspect #(
      .Cfg  (Cfg),
      .Ports(SuspectPorts)
  ) u_suspect (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .err_valid_i     (suspect_valid_q),
      .err_set_i       (suspect_set_q),
      .err_way_i       (suspect_way_q),
      .del_valid_o     (suspect_del_valid),
      .del_set_o       (suspect_del_set),
      .del_way_o       (suspect_del_way),
      .del_ready_i     (suspect_del_ready),
      .overflow_o      (suspect_overflow),
      .overflow_set_o  (suspect_overflow_set),
      .overflow_way_o  (suspect_overflow_way),
      .overflow_count_o(suspect_drops_o),
      .read_index_i    (suspect_index_i[kls_pkg::clog2_min1(Cfg.suspect_entries)-1:0]),
      .read_valid_o    (suspect_entry_valid),
      .read_set_o      (suspect_entry_set),
      .read_way_o      (suspect_entry_way),
      .read_count_o    (suspect_entry_count),
      .read_requested_o(suspect_entry_requested),
      .read_stamp_o    (suspect_entry_stamp)
  );

  always_comb begin
    suspect_entry_o = '0;
    suspect_entry_o[9:0] = 10'(suspect_entry_set);
    suspect_entry_o[19:16] = 4'(suspect_entry_way);
    suspect_entry_o[25:24] = suspect_entry_count;
    suspect_entry_o[31] = suspect_entry_valid;
  end

  logic unused_suspect;
  assign unused_suspect = ^{suspect_entry_requested, suspect_entry_stamp, suspect_index_i};

  // Merge the oldest error and the commits into the event port
  event_t event_d;

  always_comb begin
    event_d = core_event;
    if (!core_event_valid) begin
      event_d = '0;
    end
    if (!init_done_q && init_done) begin
      event_d.kind = kls_pkg::EvInitDone;
    end
    event_d.err = kls_pkg::ErrNone;
    event_d.err_set = '0;
    event_d.err_way = '0;
    if (queued_error_valid) begin
      event_d.err = queued_error.code;
      event_d.err_set = queued_error.set;
      event_d.err_way = queued_error.way;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done;
    end
  end

  assign event_valid_o = (event_d.kind != kls_pkg::EvNone) || (event_d.err != kls_pkg::ErrNone);
  assign event_o = event_d;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   queued_error_valid |-> queued_error.code != kls_pkg::ErrNone)
  else $error("kls_slice: queued error report without a code");
`endif

endmodule
