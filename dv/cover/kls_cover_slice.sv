// Cover points of one slice
`include "kls_types.svh"

module kls_cover_slice #(
    parameter kls_pkg::kls_cfg_t Cfg = kls_pkg::KlsCfgSmall,
    parameter type part_cfg_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input part_cfg_t part_cfg_i [Cfg.partitions],
    input logic      init_done_i,

    // Request ports
    input logic                                             core_req_valid_i,
    input logic              [          Cfg.partitions-1:0] core_req_ready_i,
    input logic              [kls_pkg::part_width(Cfg)-1:0] core_req_part_i,
    input kls_pkg::core_op_e                                core_req_op_i,
    input logic                                             io_req_valid_i,
    input logic              [          Cfg.partitions-1:0] io_req_ready_i,
    input logic              [kls_pkg::part_width(Cfg)-1:0] io_req_part_i,
    input logic                                             core_data_valid_i,
    input logic                                             io_rsp_valid_i,
    input logic                                             snp_valid_i,
    input logic                                             axi_ar_valid_i,
    input logic                                             axi_ar_ready_i,
    input logic                                             axi_r_valid_i,
    input logic                                             axi_r_ready_i,
    input logic                                             axi_r_last_i,
    input logic                                             axi_aw_valid_i,
    input logic                                             axi_aw_ready_i,
    input logic                                             axi_b_valid_i,
    input logic                                             axi_b_ready_i,

    // Errors on the event port
    input logic          event_valid_i,
    input kls_pkg::err_e event_err_i,
    input logic          error_dropped_i,

    // Full queues and buffers
    input logic ingress_full_i,
    input logic tracker_free_i,
    input logic wb_buffer_full_i,
    input logic pending_writes_full_i,
    input logic mem_write_queue_full_i,
    input logic wb_write_queue_full_i,
    input logic snoop_queue_full_i,
    input logic hit_line_queue_full_i,
    input logic hit_info_queue_full_i,
    input logic rsp_queue_full_i,
    input logic pull_queue_full_i,
    input logic delete_queue_full_i,
    input logic suspect_table_full_i,
    input logic pool_empty_i,

    // Upgrades of pool lines and what they meet
    input logic                                   upgrade_start_i,
    input logic [kls_pkg::tracker_width(Cfg)-1:0] upgrade_tracker_i,
    input logic                                   acks_done_valid_i,
    input logic [kls_pkg::tracker_width(Cfg)-1:0] acks_done_tracker_i,
    input logic [             Cfg.partitions-1:0] pool_available_i,
    input logic                                   pool_fallback_i,

    // Deletions that meet a held way
    input logic                 delete_retry_i,
    input logic [Cfg.cores-1:0] acks_pending_i[Cfg.trackers],

    // Uncorrectable entries isolated while the maintenance tracker runs a deletion
    input logic isolate_busy_i
);

  `define KLS_COVER(name, expr) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (expr));

  // Error codes
  logic reported;

  assign reported = event_valid_i;

  `KLS_COVER(error_tag_corrected, reported && event_err_i == kls_pkg::ErrTagCorrected)
  `KLS_COVER(error_tag_fatal, reported && event_err_i == kls_pkg::ErrTagFatal)
  `KLS_COVER(error_data_corrected, reported && event_err_i == kls_pkg::ErrDataCorrected)
  `KLS_COVER(error_data_poisoned, reported && event_err_i == kls_pkg::ErrDataPoisoned)
  `KLS_COVER(error_pool_corrected, reported && event_err_i == kls_pkg::ErrPoolCorrected)
  `KLS_COVER(error_pool_fatal, reported && event_err_i == kls_pkg::ErrPoolFatal)
  `KLS_COVER(error_map_corrected, reported && event_err_i == kls_pkg::ErrMapCorrected)
  `KLS_COVER(error_map_fatal, reported && event_err_i == kls_pkg::ErrMapFatal)
  `KLS_COVER(error_axi_read, reported && event_err_i == kls_pkg::ErrAxiRead)
  `KLS_COVER(error_axi_write, reported && event_err_i == kls_pkg::ErrAxiWrite)
  `KLS_COVER(error_bad_opcode, reported && event_err_i == kls_pkg::ErrBadOpcode)
  `KLS_COVER(error_bad_ack, reported && event_err_i == kls_pkg::ErrBadAck)
  `KLS_COVER(error_bad_write_data, reported && event_err_i == kls_pkg::ErrBadWriteData)
  `KLS_COVER(error_suspect_full, reported && event_err_i == kls_pkg::ErrSuspectFull)
  `KLS_COVER(error_suspect_delete, reported && event_err_i == kls_pkg::ErrSuspectDelete)

  // Full queues and buffers
  `KLS_COVER(full_ingress, ingress_full_i)
  `KLS_COVER(full_trackers, init_done_i && !tracker_free_i)
  `KLS_COVER(full_wb_buffer, wb_buffer_full_i)
  `KLS_COVER(full_pending_writes, pending_writes_full_i)
  `KLS_COVER(full_mem_write_queue, mem_write_queue_full_i)
  `KLS_COVER(full_wb_write_queue, wb_write_queue_full_i)
  `KLS_COVER(full_snoop_queue, snoop_queue_full_i)
  `KLS_COVER(full_hit_line_queue, hit_line_queue_full_i)
  `KLS_COVER(full_hit_info_queue, hit_info_queue_full_i)
  `KLS_COVER(full_rsp_queue, rsp_queue_full_i)
  `KLS_COVER(full_pull_queue, pull_queue_full_i)
  `KLS_COVER(full_delete_queue, delete_queue_full_i)
  `KLS_COVER(full_suspect_table, suspect_table_full_i)
  `KLS_COVER(full_error_queue, error_dropped_i)
  `KLS_COVER(full_pool, pool_empty_i)

  // Track upgrades of pool lines until their acks are in
  logic [Cfg.trackers-1:0] upgrade_q;
  logic                    upgrading;
  logic                    quota_spent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upgrade_q <= '0;
    end else begin
      if (acks_done_valid_i) begin
        upgrade_q[acks_done_tracker_i] <= 1'b0;
      end
      if (upgrade_start_i) begin
        upgrade_q[upgrade_tracker_i] <= 1'b1;
      end
    end
  end

  always_comb begin
    quota_spent = 1'b0;
    for (int unsigned part = 0; part < Cfg.partitions; part++) begin
      quota_spent |= !pool_available_i[part] && part_cfg_i[part].pool_quota != '0;
    end
  end

  assign upgrading = upgrade_q != '0;

  `KLS_COVER(pool_full_during_upgrade, upgrading && pool_empty_i)
  `KLS_COVER(quota_spent_during_upgrade, upgrading && quota_spent)
  `KLS_COVER(pool_fallback_during_upgrade, upgrading && pool_fallback_i)

  // Deletion of an entry with a tracker and a back-invalidation in flight
  logic snoop_acks_pending;

  always_comb begin
    snoop_acks_pending = 1'b0;
    for (int unsigned tracker = 0; tracker < Cfg.trackers; tracker++) begin
      snoop_acks_pending |= acks_pending_i[tracker] != '0;
    end
  end

  `KLS_COVER(delete_held_way_snoops_pending, delete_retry_i && snoop_acks_pending)
  `KLS_COVER(isolate_during_deletion, isolate_busy_i)

  // Writebacks of a partition without reserved trackers while every tracker is taken
  logic wb_flood;

  assign wb_flood = core_req_valid_i && core_req_ready_i[core_req_part_i] &&
      core_req_op_i == kls_pkg::CoreWriteBack &&
      part_cfg_i[core_req_part_i].reserved_trackers == '0 && !tracker_free_i;

  `KLS_COVER(writeback_flood_no_reserve, wb_flood)

  `undef KLS_COVER

  // Reset in traffic, then an access in the first open cycle
  // These flops keep their value through reset on purpose, to link the traffic before a reset
  // to the first cycle after it.
  localparam int unsigned Window = 16;

  logic [4:0] core_recent = '0;
  logic [4:0] io_recent = '0;
  logic [7:0] reads_open = '0;
  logic [7:0] writes_open = '0;
  logic       running = 1'b0;
  logic       init_done_before = 1'b0;
  logic       core_reset_seen = 1'b0;
  logic       io_reset_seen = 1'b0;
  logic       core_opened = 1'b0;
  logic       io_opened = 1'b0;
  logic       core_transfer;
  logic       io_transfer;
  logic       reset_edge;

  assign core_transfer = core_req_valid_i && core_req_ready_i[core_req_part_i];
  assign io_transfer = io_req_valid_i && io_req_ready_i[io_req_part_i];
  assign reset_edge = running && !rst_ni;

  always @(posedge clk_i) begin
    running <= rst_ni;
    if (rst_ni) begin
      init_done_before <= init_done_i;
      core_recent <= (core_transfer || core_data_valid_i || snp_valid_i) ? 5'(Window) :
          (core_recent != '0) ? core_recent - 1'b1 : '0;
      io_recent <= (io_transfer || io_rsp_valid_i) ? 5'(Window) :
          (io_recent != '0) ? io_recent - 1'b1 : '0;
      reads_open <= reads_open + 8'(axi_ar_valid_i && axi_ar_ready_i) -
          8'(axi_r_valid_i && axi_r_ready_i && axi_r_last_i);
      writes_open <= writes_open + 8'(axi_aw_valid_i && axi_aw_ready_i) -
          8'(axi_b_valid_i && axi_b_ready_i);
      if (core_req_ready_i != '0) begin
        core_opened <= 1'b1;
        core_reset_seen <= 1'b0;
      end
      if (io_req_ready_i != '0) begin
        io_opened <= 1'b1;
        io_reset_seen <= 1'b0;
      end
    end else begin
      core_opened <= 1'b0;
      io_opened   <= 1'b0;
      reads_open  <= '0;
      writes_open <= '0;
      if (reset_edge) begin
        core_reset_seen <= core_recent != '0;
        io_reset_seen   <= io_recent != '0;
      end
    end
  end

  reset_in_core_traffic :
  cover property (@(posedge clk_i) reset_edge && core_recent != '0);
  reset_in_io_traffic :
  cover property (@(posedge clk_i) reset_edge && io_recent != '0);
  reset_in_memory_traffic :
  cover property (@(posedge clk_i) reset_edge && (reads_open != '0 || writes_open != '0));
  reset_during_init :
  cover property (@(posedge clk_i) reset_edge && !init_done_before);
  core_access_first_cycle_after_reset :
  cover property (@(posedge clk_i) rst_ni && core_reset_seen && !core_opened && core_transfer);
  io_access_first_cycle_after_reset :
  cover property (@(posedge clk_i) rst_ni && io_reset_seen && !io_opened && io_transfer);

endmodule
