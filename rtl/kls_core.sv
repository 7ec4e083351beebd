// Slice core: trackers and tag pipeline
`include "kls_types.svh"
`include "kls_core_types.svh"

module kls_core #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type core_wdata_t = logic,
    parameter type event_t = logic,
    parameter type part_cfg_t = logic,
    parameter type admit_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input  logic                                 enable_i,
    input  part_cfg_t                            part_cfg_i [Cfg.partitions],
    output logic      [Cfg.partitions-1:0][15:0] occupancy_o,

    // Ingress
    output logic                                     free_valid_o,
    output logic   [kls_pkg::tracker_width(Cfg)-1:0] free_tracker_o,
    input  logic                                     admit_valid_i,
    input  admit_t                                   admit_i,
    output logic                                     retire_valid_o,
    output logic   [   kls_pkg::part_width(Cfg)-1:0] retire_part_o,

    // Initialization sweep
    input  logic                               init_valid_i,
    input  logic [kls_pkg::set_width(Cfg)-1:0] init_set_i,
    output logic                               init_ready_o,
    input  logic                               init_done_i,

    // Maintenance commands
    input  logic                       maint_cmd_valid_i,
    input  kls_pkg::maint_cmd_t        maint_cmd_i,
    output logic                       maint_cmd_ready_o,
    output logic                       maint_done_valid_o,
    output logic                [63:0] maint_done_data_o,
    output logic                       maint_busy_o,

    // Deletions asked for by the suspect table
    input  logic                               suspect_valid_i,
    input  logic [kls_pkg::set_width(Cfg)-1:0] suspect_set_i,
    input  logic [kls_pkg::way_width(Cfg)-1:0] suspect_way_i,
    output logic                               suspect_ready_o,
    output logic                               suspect_done_o,
    output logic [kls_pkg::set_width(Cfg)-1:0] suspect_done_set_o,
    output logic [kls_pkg::way_width(Cfg)-1:0] suspect_done_way_o,

    // Data array
    output logic                                                       da_req_o,
    output logic                                                       da_we_o,
    output logic [kls_pkg::set_width(Cfg)+kls_pkg::way_width(Cfg)-1:0] da_row_o,
    output logic [                             kls_pkg::LineWidth-1:0] da_wdata_o,
    input  logic [                             kls_pkg::LineWidth-1:0] da_rdata_i,
    input  logic                                                       da_corrected_i,
    input  logic [                          kls_pkg::BeatsPerLine-1:0] da_uncorrectable_i,

    // Line buffers
    output logic [kls_pkg::tracker_width(Cfg)-1:0] lb_pipe_trk_o,
    input  logic [         kls_pkg::LineWidth-1:0] lb_pipe_data_i,
    input  logic [      kls_pkg::BeatsPerLine-1:0] lb_pipe_poison_i,
    output logic                                   lb_wdata_valid_o,
    output logic [kls_pkg::tracker_width(Cfg)-1:0] lb_wdata_trk_o,
    output logic [         kls_pkg::LineWidth-1:0] lb_wdata_o,
    output logic [      kls_pkg::BeatsPerLine-1:0] lb_wpoison_o,
    output logic                                   lb_io_valid_o,
    output logic [kls_pkg::tracker_width(Cfg)-1:0] lb_io_trk_o,
    output logic [         kls_pkg::LineWidth-1:0] lb_io_data_o,
    output logic [      kls_pkg::BeatsPerLine-1:0] lb_io_poison_o,

    // I/O responses and write data
    output logic [Cfg.trackers-1:0]                       io_pull_open_o,
    output logic [Cfg.trackers-1:0]                       io_comp_open_o,
    output logic [Cfg.trackers-1:0]                       io_send_open_o,
    output logic [Cfg.trackers-1:0]                       io_wdata_open_o,
    output logic [Cfg.trackers-1:0][Cfg.txn_id_width-1:0] txn_o,
    input  logic [Cfg.trackers-1:0]                       io_pull_mask_i,
    input  logic [Cfg.trackers-1:0]                       io_comp_mask_i,
    input  logic [Cfg.trackers-1:0]                       io_send_mask_i,
    input  logic [Cfg.trackers-1:0]                       io_wdata_mask_i,

    // Core write data
    input  logic        core_wdata_valid_i,
    input  core_wdata_t core_wdata_i,
    output logic        core_wdata_ready_o,

    // Memory port
    output logic                                               mem_rd_valid_o,
    output logic [            kls_pkg::tracker_width(Cfg)-1:0] mem_rd_trk_o,
    output logic [          kls_pkg::line_addr_width(Cfg)-1:0] mem_rd_addr_o,
    output logic                                               mem_rd_fwd_o,
    input  logic                                               fwd_done_valid_i,
    input  logic [            kls_pkg::tracker_width(Cfg)-1:0] fwd_done_trk_i,
    input  logic                                               mem_rd_done_valid_i,
    input  logic [            kls_pkg::tracker_width(Cfg)-1:0] mem_rd_done_trk_i,
    input  logic                                               mem_rd_done_error_i,
    input  logic                                               wb_avail_evict_i,
    input  logic                                               wb_avail_other_i,
    output logic                                               wb_alloc_valid_o,
    output logic                                               wb_alloc_evict_o,
    output logic [          kls_pkg::line_addr_width(Cfg)-1:0] wb_alloc_addr_o,
    input  logic [    kls_pkg::clog2_min1(Cfg.wb_entries)-1:0] wb_alloc_idx_i,
    output logic                                               wb_fill_valid_o,
    output logic [    kls_pkg::clog2_min1(Cfg.wb_entries)-1:0] wb_fill_idx_o,
    output logic [                     kls_pkg::LineWidth-1:0] wb_fill_data_o,
    output logic [                  kls_pkg::BeatsPerLine-1:0] wb_fill_poison_o,
    output logic                                               wb_lb_valid_o,
    output logic [    kls_pkg::clog2_min1(Cfg.wb_entries)-1:0] wb_lb_idx_o,
    output logic [            kls_pkg::tracker_width(Cfg)-1:0] wb_lb_trk_o,
    output logic                                               wb_commit_valid_o,
    output logic [    kls_pkg::clog2_min1(Cfg.wb_entries)-1:0] wb_commit_idx_o,
    output logic                                               wb_commit_write_o,
    input  logic                                               wb_freed_i,
    input  logic [                         Cfg.wb_entries-1:0] wb_free_i,
    output logic [          kls_pkg::line_addr_width(Cfg)-1:0] cmp_addr_o,
    input  logic                                               cmp_wb_hit_i,
    input  logic [    kls_pkg::clog2_min1(Cfg.wb_entries)-1:0] cmp_wb_idx_i,
    input  logic [                     Cfg.pending_writes-1:0] cmp_pw_vec_i,
    output logic                                               buf_rd_valid_o,
    output logic [    kls_pkg::clog2_min1(Cfg.wb_entries)-1:0] buf_rd_idx_o,
    input  logic [                         Cfg.wb_entries-1:0] buf_busy_i,
    input  logic [                     kls_pkg::LineWidth-1:0] buf_rd_data_i,
    input  logic [                  kls_pkg::BeatsPerLine-1:0] buf_rd_poison_i,
    output logic                                               buf_rd_used_o,
    output logic [                     kls_pkg::LineWidth-1:0] fwd_line_o,
    output logic [                  kls_pkg::BeatsPerLine-1:0] fwd_line_poison_o,
    input  logic                                               line_avail_i,
    input  logic                                               line_avail2_i,
    output logic                                               line_reserve_o,
    output logic                                               wb_lb_reserve_o,
    input  logic                                               pw_done_valid_i,
    input  logic [kls_pkg::clog2_min1(Cfg.pending_writes)-1:0] pw_done_idx_i,

    // Directory
    input  logic                                                       snp_avail_i,
    output logic                                                       snp_send_valid_o,
    output kls_pkg::snp_op_e                                           snp_send_op_o,
    output logic             [      kls_pkg::line_addr_width(Cfg)-1:0] snp_send_addr_o,
    output logic             [                          Cfg.cores-1:0] snp_send_targets_o,
    output logic                                                       snp_send_owner_o,
    output logic             [        kls_pkg::tracker_width(Cfg)-1:0] snp_send_trk_o,
    output logic                                                       snp_send_to_wb_o,
    output logic             [kls_pkg::clog2_min1(Cfg.wb_entries)-1:0] snp_send_wb_idx_o,
    input  logic                                                       acks_done_valid_i,
    input  logic             [        kls_pkg::tracker_width(Cfg)-1:0] acks_done_trk_i,
    input  logic                                                       acks_done_data_i,
    input  logic                                                       compack_valid_i,
    input  logic             [        kls_pkg::tracker_width(Cfg)-1:0] compack_trk_i,
    input  logic                                                       compack_data_i,
    output logic             [                       Cfg.trackers-1:0] compack_expected_o,

    // Responses
    input  logic                                                  data_avail_i,
    input  logic                                                  rsp_avail_i,
    output logic                                                  data_reserve_o,
    output logic                                                  rsp_reserve_o,
    output logic                                                  hit_valid_o,
    output kls_pkg::core_data_e                                   hit_resp_o,
    output logic                                                  hit_no_alloc_o,
    output logic                [   kls_pkg::core_width(Cfg)-1:0] hit_core_o,
    output logic                [           Cfg.txn_id_width-1:0] hit_txn_o,
    output logic                [kls_pkg::tracker_width(Cfg)-1:0] hit_trk_o,
    output logic                [         kls_pkg::LineWidth-1:0] hit_data_o,
    output logic                [      kls_pkg::BeatsPerLine-1:0] hit_poison_o,
    output logic                                                  rsp_valid_o,
    output kls_pkg::core_rsp_e                                    rsp_type_o,
    output logic                [   kls_pkg::core_width(Cfg)-1:0] rsp_core_o,
    output logic                [           Cfg.txn_id_width-1:0] rsp_txn_o,
    output logic                [kls_pkg::tracker_width(Cfg)-1:0] rsp_trk_o,
    output logic                                                  pull_valid_o,
    output logic                [   kls_pkg::core_width(Cfg)-1:0] pull_core_o,
    output logic                [           Cfg.txn_id_width-1:0] pull_txn_o,
    output logic                [kls_pkg::tracker_width(Cfg)-1:0] pull_trk_o,
    input  logic                                                  pull_ready_i,
    output logic                                                  miss_valid_o,
    output kls_pkg::core_data_e                                   miss_resp_o,
    output logic                                                  miss_no_alloc_o,
    output logic                [   kls_pkg::core_width(Cfg)-1:0] miss_core_o,
    output logic                [           Cfg.txn_id_width-1:0] miss_txn_o,
    output logic                [kls_pkg::tracker_width(Cfg)-1:0] miss_trk_o,
    input  logic                                                  miss_ready_i,

    // Events and errors
    output logic                                        event_valid_o,
    output event_t                                      event_o,
    output logic                                        wdata_error_valid_o,
    output kls_pkg::err_e                               wdata_error_o,
    output logic                                        ack_error_valid_o,
    output kls_pkg::err_e                               ack_error_o,
    output logic                                        tag_error_valid_o,
    output kls_pkg::err_e                               tag_error_o,
    output logic          [kls_pkg::way_width(Cfg)-1:0] tag_error_way_o,
    output logic                                        data_error_valid_o,
    output kls_pkg::err_e                               data_error_o,
    output logic          [kls_pkg::way_width(Cfg)-1:0] data_error_way_o,
    output logic          [kls_pkg::set_width(Cfg)-1:0] error_set_o,
    output logic                                        pool_error_valid_o,
    output kls_pkg::err_e                               pool_error_o,
    output logic          [kls_pkg::set_width(Cfg)-1:0] pool_error_set_o,
    output logic          [kls_pkg::way_width(Cfg)-1:0] pool_error_way_o,

    // Sharer pool
    output logic [Cfg.partitions-1:0][10:0] pool_used_o,
    output logic [Cfg.partitions-1:0] pool_available_o,
    output logic [1:0] snp_held_o
);

  `KLS_SLICE_TYPES(Cfg)
  `KLS_CORE_TYPES(Cfg)

  issue_t     issue;
  logic       issue_valid;
  logic       issue_ready;
  line_addr_t cmp_line;
  set_t       cmp_set;
  trk_vec_t   cmp_victim;
  way_mask_t  cmp_held;
  part_t      cmp_part;
  way_mask_t  cmp_stash;
  logic       retire_valid;
  trk_t       retire_trk;
  logic       report_valid;
  report_t    report;
  logic       s5_valid;
  trk_t       s5_trk;
  logic       credit_grant;
  logic       pool_convert;
  part_t      pool_convert_part;
  logic       pool_free;
  part_t      pool_free_part;
  logic       pool_return;
  part_t      pool_return_part;
  part_vec_t  wb_bound_freed;

  // Maintenance sequencer, its map pass and its tracker
  localparam int unsigned MaintTracker = Cfg.trackers - 1;

  logic       maint_pass_valid;
  issue_t     maint_pass;
  logic       maint_pass_ready;
  logic       maint_result_valid;
  tag_entry_t maint_entry;
  logic       maint_fatal;
  way_mask_t  maint_map;
  logic       maint_map_fatal;
  logic       maint_held;
  set_t       holder_set;
  way_t       holder_way;
  logic       holder_valid;
  line_addr_t holder_addr;
  part_t      holder_part;
  trk_vec_t   holders;
  logic       maint_deleted;
  logic       maint_admit_valid;
  line_addr_t maint_admit_addr;
  way_t       maint_admit_way;
  part_t      maint_admit_part;
  logic       maint_admit_ready;
  logic       maint_flushed;
  logic       maint_retired;
  logic       scrub_hold_valid;
  logic       maint_admit_evict;
  logic       evict_valid;
  set_t       evict_set;
  way_mask_t  evict_ways;
  trk_t       scrub_hold_trk;

  assign maint_flushed = report_valid && report.tracker == trk_t'(MaintTracker) &&
      report.pass == kls_pkg::PassFill;
  assign maint_retired = retire_valid && retire_trk == trk_t'(MaintTracker);

  // Isolated entries whose holder retires, and the tracker that retires
  logic maint_retry;
  logic isolate_valid;
  set_t isolate_set;
  way_t isolate_way;
  logic pending_valid;
  trk_t pending_trk;
  set_t pending_set;
  way_t pending_way;
  logic pending_take;
  logic keep_valid;
  trk_t keep_trk;
  logic retire_hold;
  set_t retire_set;
  way_t retire_way;

  kls_maint #(
      .Cfg         (Cfg),
      .issue_port_t(issue_t),
      .entry_t     (tag_entry_t)
  ) u_maint (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cmd_valid_i       (maint_cmd_valid_i),
      .cmd_i             (maint_cmd_i),
      .cmd_ready_o       (maint_cmd_ready_o),
      .done_valid_o      (maint_done_valid_o),
      .done_data_o       (maint_done_data_o),
      .suspect_valid_i   (suspect_valid_i),
      .suspect_set_i     (suspect_set_i),
      .suspect_way_i     (suspect_way_i),
      .suspect_ready_o   (suspect_ready_o),
      .pending_valid_i   (pending_valid),
      .pending_trk_i     (pending_trk),
      .pending_set_i     (pending_set),
      .pending_way_i     (pending_way),
      .pending_take_o    (pending_take),
      .keep_valid_o      (keep_valid),
      .keep_trk_o        (keep_trk),
      .suspect_done_o    (suspect_done_o),
      .suspect_set_o     (suspect_done_set_o),
      .suspect_way_o     (suspect_done_way_o),
      .evict_valid_i     (evict_valid),
      .evict_set_i       (evict_set),
      .evict_ways_i      (evict_ways),
      .pass_valid_o      (maint_pass_valid),
      .pass_o            (maint_pass),
      .pass_ready_i      (maint_pass_ready),
      .result_valid_i    (maint_result_valid),
      .result_entry_i    (maint_entry),
      .result_fatal_i    (maint_fatal),
      .result_map_i      (maint_map),
      .result_map_fatal_i(maint_map_fatal),
      .result_held_i     (maint_held),
      .result_deleted_i  (maint_deleted),
      .result_retry_i    (maint_retry),
      .holder_set_o      (holder_set),
      .holder_way_o      (holder_way),
      .holder_valid_i    (holder_valid),
      .holder_addr_i     (holder_addr),
      .holder_part_i     (holder_part),
      .admit_valid_o     (maint_admit_valid),
      .admit_addr_o      (maint_admit_addr),
      .admit_way_o       (maint_admit_way),
      .admit_part_o      (maint_admit_part),
      .admit_evict_o     (maint_admit_evict),
      .admit_ready_i     (maint_admit_ready),
      .flushed_i         (maint_flushed),
      .retired_i         (maint_retired),
      .busy_o            (maint_busy_o)
  );

  // Pass weights of the partitions
  logic [Cfg.partitions-1:0][3:0] pass_weight;

  always_comb begin
    for (int unsigned part = 0; part < Cfg.partitions; part++) begin
      pass_weight[part] = part_cfg_i[part].weight;
    end
  end

  kls_tracker #(
      .Cfg          (Cfg),
      .core_wdata_t (core_wdata_t),
      .admit_port_t (admit_t),
      .issue_port_t (issue_t),
      .report_port_t(report_t)
  ) u_tracker (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .free_valid_o       (free_valid_o),
      .free_tracker_o     (free_tracker_o),
      .admit_valid_i      (admit_valid_i),
      .admit_i            (admit_i),
      .retire_valid_o     (retire_valid),
      .retire_part_o      (retire_part_o),
      .retire_trk_o       (retire_trk),
      .maint_admit_valid_i(maint_admit_valid),
      .maint_admit_addr_i (maint_admit_addr),
      .maint_admit_way_i  (maint_admit_way),
      .maint_admit_part_i (maint_admit_part),
      .maint_admit_evict_i(maint_admit_evict),
      .maint_admit_ready_o(maint_admit_ready),
      .holder_set_i       (holder_set),
      .holder_way_i       (holder_way),
      .holder_valid_o     (holder_valid),
      .holder_addr_o      (holder_addr),
      .holder_part_o      (holder_part),
      .holders_o          (holders),
      .isolate_valid_i    (isolate_valid),
      .isolate_set_i      (isolate_set),
      .isolate_way_i      (isolate_way),
      .pending_valid_o    (pending_valid),
      .pending_trk_o      (pending_trk),
      .pending_set_o      (pending_set),
      .pending_way_o      (pending_way),
      .pending_take_i     (pending_take),
      .keep_valid_i       (keep_valid),
      .keep_trk_i         (keep_trk),
      .retire_hold_o      (retire_hold),
      .retire_set_o       (retire_set),
      .retire_way_o       (retire_way),
      .retire_hold_valid_i(scrub_hold_valid),
      .retire_hold_trk_i  (scrub_hold_trk),
      .weight_i           (pass_weight),
      .issue_valid_o      (issue_valid),
      .issue_o            (issue),
      .issue_ready_i      (issue_ready),
      .cmp_line_i         (cmp_line),
      .cmp_set_i          (cmp_set),
      .cmp_victim_o       (cmp_victim),
      .cmp_held_o         (cmp_held),
      .cmp_part_i         (cmp_part),
      .cmp_stash_o        (cmp_stash),
      .report_valid_i     (report_valid),
      .report_i           (report),
      .s5_valid_i         (s5_valid),
      .s5_trk_i           (s5_trk),
      .rsp_avail_i        (rsp_avail_i),
      .data_avail_i       (data_avail_i),
      .wb_avail_evict_i   (wb_avail_evict_i),
      .wb_avail_other_i   (wb_avail_other_i),
      .snp_avail_i        (snp_avail_i),
      .core_wdata_valid_i (core_wdata_valid_i),
      .core_wdata_i       (core_wdata_i),
      .core_wdata_ready_o (core_wdata_ready_o),
      .lb_wdata_valid_o   (lb_wdata_valid_o),
      .lb_wdata_trk_o     (lb_wdata_trk_o),
      .lb_wdata_o         (lb_wdata_o),
      .lb_wpoison_o       (lb_wpoison_o),
      .mem_rd_done_valid_i(mem_rd_done_valid_i),
      .mem_rd_done_trk_i  (mem_rd_done_trk_i),
      .mem_rd_done_error_i(mem_rd_done_error_i),
      .fwd_done_valid_i   (fwd_done_valid_i),
      .fwd_done_trk_i     (fwd_done_trk_i),
      .wb_lb_valid_o      (wb_lb_valid_o),
      .wb_lb_idx_o        (wb_lb_idx_o),
      .wb_lb_trk_o        (wb_lb_trk_o),
      .wb_lb_allow_i      (line_avail2_i),
      .wb_lb_reserve_o    (wb_lb_reserve_o),
      .wb_commit_valid_o  (wb_commit_valid_o),
      .wb_commit_idx_o    (wb_commit_idx_o),
      .wb_commit_write_o  (wb_commit_write_o),
      .pw_done_valid_i    (pw_done_valid_i),
      .pw_done_idx_i      (pw_done_idx_i),
      .wb_freed_i         (wb_freed_i),
      .wb_bound_freed_i   (wb_bound_freed),
      .acks_done_valid_i  (acks_done_valid_i),
      .acks_done_trk_i    (acks_done_trk_i),
      .acks_done_data_i   (acks_done_data_i),
      .compack_valid_i    (compack_valid_i),
      .compack_trk_i      (compack_trk_i),
      .compack_data_i     (compack_data_i),
      .compack_expected_o (compack_expected_o),
      .pull_valid_o       (pull_valid_o),
      .pull_core_o        (pull_core_o),
      .pull_txn_o         (pull_txn_o),
      .pull_trk_o         (pull_trk_o),
      .pull_ready_i       (pull_ready_i),
      .miss_valid_o       (miss_valid_o),
      .miss_resp_o        (miss_resp_o),
      .miss_no_alloc_o    (miss_no_alloc_o),
      .miss_core_o        (miss_core_o),
      .miss_txn_o         (miss_txn_o),
      .miss_trk_o         (miss_trk_o),
      .miss_ready_i       (miss_ready_i),
      .io_pull_open_o     (io_pull_open_o),
      .io_comp_open_o     (io_comp_open_o),
      .io_send_open_o     (io_send_open_o),
      .io_wdata_open_o    (io_wdata_open_o),
      .txn_o              (txn_o),
      .io_pull_mask_i     (io_pull_mask_i),
      .io_comp_mask_i     (io_comp_mask_i),
      .io_send_mask_i     (io_send_mask_i),
      .io_wdata_mask_i    (io_wdata_mask_i),
      .error_valid_o      (wdata_error_valid_o),
      .error_o            (wdata_error_o),
      .ack_error_valid_o  (ack_error_valid_o),
      .ack_error_o        (ack_error_o)
  );

  kls_tag_pipe #(
      .Cfg          (Cfg),
      .part_cfg_t   (part_cfg_t),
      .issue_port_t (issue_t),
      .report_port_t(report_t),
      .event_t      (event_t),
      .entry_t      (tag_entry_t)
  ) u_pipe (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .part_cfg_i        (part_cfg_i),
      .occupancy_o       (occupancy_o),
      .init_valid_i      (init_valid_i),
      .init_set_i        (init_set_i),
      .init_ready_o      (init_ready_o),
      .init_done_i       (init_done_i),
      .maint_valid_i     (maint_pass_valid),
      .maint_pass_i      (maint_pass),
      .maint_ready_o     (maint_pass_ready),
      .maint_rd_valid_o  (maint_result_valid),
      .maint_entry_o     (maint_entry),
      .maint_fatal_o     (maint_fatal),
      .maint_map_o       (maint_map),
      .maint_map_fatal_o (maint_map_fatal),
      .maint_held_o      (maint_held),
      .maint_deleted_o   (maint_deleted),
      .maint_retry_o     (maint_retry),
      .isolate_valid_o   (isolate_valid),
      .isolate_set_o     (isolate_set),
      .isolate_way_o     (isolate_way),
      .retire_hold_i     (retire_hold),
      .retire_set_i      (retire_set),
      .retire_way_i      (retire_way),
      .evict_valid_o     (evict_valid),
      .evict_set_o       (evict_set),
      .evict_ways_o      (evict_ways),
      .scrub_hold_valid_o(scrub_hold_valid),
      .scrub_hold_trk_o  (scrub_hold_trk),
      .issue_valid_i     (issue_valid),
      .issue_i           (issue),
      .issue_ready_o     (issue_ready),
      .trk_cmp_line_o    (cmp_line),
      .trk_cmp_set_o     (cmp_set),
      .trk_cmp_victim_i  (cmp_victim),
      .trk_cmp_held_i    (cmp_held),
      .trk_holders_i     (holders),
      .trk_kept_i        (holder_valid),
      .trk_cmp_part_o    (cmp_part),
      .trk_cmp_stash_i   (cmp_stash),
      .retire_valid_i    (retire_valid),
      .retire_trk_i      (retire_trk),
      .report_valid_o    (report_valid),
      .report_o          (report),
      .s5_valid_o        (s5_valid),
      .s5_trk_o          (s5_trk),
      .da_req_o          (da_req_o),
      .da_we_o           (da_we_o),
      .da_row_o          (da_row_o),
      .da_wdata_o        (da_wdata_o),
      .da_rdata_i        (da_rdata_i),
      .da_corrected_i    (da_corrected_i),
      .da_uncorrectable_i(da_uncorrectable_i),
      .lb_pipe_trk_o     (lb_pipe_trk_o),
      .lb_pipe_data_i    (lb_pipe_data_i),
      .lb_pipe_poison_i  (lb_pipe_poison_i),
      .lb_io_valid_o     (lb_io_valid_o),
      .lb_io_trk_o       (lb_io_trk_o),
      .lb_io_data_o      (lb_io_data_o),
      .lb_io_poison_o    (lb_io_poison_o),
      .mem_rd_valid_o    (mem_rd_valid_o),
      .mem_rd_trk_o      (mem_rd_trk_o),
      .mem_rd_addr_o     (mem_rd_addr_o),
      .mem_rd_fwd_o      (mem_rd_fwd_o),
      .wb_avail_evict_i  (wb_avail_evict_i),
      .wb_avail_other_i  (wb_avail_other_i),
      .wb_alloc_valid_o  (wb_alloc_valid_o),
      .wb_alloc_evict_o  (wb_alloc_evict_o),
      .wb_alloc_addr_o   (wb_alloc_addr_o),
      .wb_alloc_idx_i    (wb_alloc_idx_i),
      .wb_fill_valid_o   (wb_fill_valid_o),
      .wb_fill_idx_o     (wb_fill_idx_o),
      .wb_fill_data_o    (wb_fill_data_o),
      .wb_fill_poison_o  (wb_fill_poison_o),
      .cmp_addr_o        (cmp_addr_o),
      .cmp_wb_hit_i      (cmp_wb_hit_i),
      .cmp_wb_idx_i      (cmp_wb_idx_i),
      .cmp_pw_vec_i      (cmp_pw_vec_i),
      .buf_rd_valid_o    (buf_rd_valid_o),
      .buf_rd_idx_o      (buf_rd_idx_o),
      .buf_busy_i        (buf_busy_i),
      .buf_rd_data_i     (buf_rd_data_i),
      .buf_rd_poison_i   (buf_rd_poison_i),
      .buf_rd_used_o     (buf_rd_used_o),
      .fwd_line_o        (fwd_line_o),
      .fwd_line_poison_o (fwd_line_poison_o),
      .line_avail_i      (line_avail_i),
      .line_reserve_o    (line_reserve_o),
      .pw_done_valid_i   (pw_done_valid_i),
      .pw_done_idx_i     (pw_done_idx_i),
      .wb_freed_i        (wb_freed_i),
      .wb_free_i         (wb_free_i),
      .wb_bound_freed_o  (wb_bound_freed),
      .snp_avail_i       (snp_avail_i),
      .snp_send_valid_o  (snp_send_valid_o),
      .snp_send_op_o     (snp_send_op_o),
      .snp_send_addr_o   (snp_send_addr_o),
      .snp_send_targets_o(snp_send_targets_o),
      .snp_send_owner_o  (snp_send_owner_o),
      .snp_send_trk_o    (snp_send_trk_o),
      .snp_send_to_wb_o  (snp_send_to_wb_o),
      .snp_send_wb_idx_o (snp_send_wb_idx_o),
      .data_avail_i      (data_avail_i),
      .rsp_avail_i       (rsp_avail_i),
      .data_reserve_o    (data_reserve_o),
      .rsp_reserve_o     (rsp_reserve_o),
      .hit_valid_o       (hit_valid_o),
      .hit_resp_o        (hit_resp_o),
      .hit_no_alloc_o    (hit_no_alloc_o),
      .hit_core_o        (hit_core_o),
      .hit_txn_o         (hit_txn_o),
      .hit_trk_o         (hit_trk_o),
      .hit_data_o        (hit_data_o),
      .hit_poison_o      (hit_poison_o),
      .rsp_valid_o       (rsp_valid_o),
      .rsp_type_o        (rsp_type_o),
      .rsp_core_o        (rsp_core_o),
      .rsp_txn_o         (rsp_txn_o),
      .rsp_trk_o         (rsp_trk_o),
      .event_valid_o     (event_valid_o),
      .event_o           (event_o),
      .tag_error_valid_o (tag_error_valid_o),
      .tag_error_o       (tag_error_o),
      .tag_error_way_o   (tag_error_way_o),
      .data_error_valid_o(data_error_valid_o),
      .data_error_o      (data_error_o),
      .data_error_way_o  (data_error_way_o),
      .error_set_o       (error_set_o),
      .credit_grant_i    (credit_grant),
      .credit_tracker_i  (admit_i.tracker),
      .pool_take_o       (pool_convert),
      .pool_take_part_o  (pool_convert_part),
      .pool_free_o       (pool_free),
      .pool_free_part_o  (pool_free_part),
      .pool_return_o     (pool_return),
      .pool_return_part_o(pool_return_part),
      .snp_held_o        (snp_held_o),
      .pool_error_valid_o(pool_error_valid_o),
      .pool_error_o      (pool_error_o),
      .pool_error_set_o  (pool_error_set_o),
      .pool_error_way_o  (pool_error_way_o)
  );

  // Sharer pool credits, taken by ReadShared at admission
  logic [Cfg.partitions-1:0][10:0] pool_quota;

  always_comb begin
    for (int unsigned part = 0; part < Cfg.partitions; part++) begin
      pool_quota[part] = part_cfg_i[part].pool_quota;
    end
  end

  kls_pool_credit #(
      .Cfg(Cfg)
  ) u_pool_credit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .quota_i       (pool_quota),
      .available_o   (pool_available_o),
      .request_i     (admit_valid_i && admit_i.op == kls_pkg::ReqReadShared),
      .request_part_i(admit_i.part),
      .grant_o       (credit_grant),
      .return_i      (pool_return),
      .return_part_i (pool_return_part),
      .convert_i     (pool_convert),
      .convert_part_i(pool_convert_part),
      .free_i        (pool_free),
      .free_part_i   (pool_free_part),
      .held_o        (pool_used_o)
  );

  // The maintenance tracker is not counted against any partition
  assign retire_valid_o = retire_valid && retire_trk != trk_t'(MaintTracker);

  logic unused_enable;
  assign unused_enable = enable_i;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        wdata_error_valid_o,
        ack_error_valid_o,
        tag_error_valid_o,
        data_error_valid_o,
        pool_error_valid_o
      }
  ))
  else $error("kls_core: unknown error report valid");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit_valid_i |-> credit_grant == admit_i.pool_credit)
  else $error("kls_core: admission of tracker %0d disagrees with its pool credit", admit_i.tracker);

`endif

endmodule
