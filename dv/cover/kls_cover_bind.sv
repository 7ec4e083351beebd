// Cover modules bound to the cache units

bind kls_tag_decide kls_cover_decide #(
    .Cfg       (Cfg),
    .part_cfg_t(part_cfg_t)
) u_cover_decide (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .part_cfg_i     (part_cfg_i),
    .valid_i        (s3_q.valid && !s3_q.init),
    .lookup_i       (lookup),
    .commit_i       (commit),
    .outcome_i      (outcome),
    .sleep_i        (sleep),
    .op_i           (s3_q.op.op),
    .part_i         (s3_q.op.part),
    .alloc_part_i   (s3_q.alloc_part),
    .hit_i          (hit),
    .hit_way_i      (hit_way),
    .entry_valid_i  (entry.valid),
    .entry_dirty_i  (entry.dirty),
    .entry_part_i   (entry.part),
    .entry_mode_i   (entry.dir_mode),
    .entry_write_i  (entry_write),
    .next_mode_i    (entry_next.dir_mode),
    .deleted_i      (row.deleted),
    .delete_hit_i   (delete_hit),
    .delete_retry_i (delete_retry),
    .victim_valid_i (victim_valid),
    .victim_dirty_i (victim_entry.dirty),
    .victim_part_i  (victim_entry.part),
    .victim_way_i   (evict_way)
);

bind kls_slice kls_cover_slice #(
    .Cfg       (Cfg),
    .part_cfg_t(part_cfg_t)
) u_cover_slice (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .part_cfg_i            (part_cfg_i),
    .init_done_i           (init_done),
    .core_req_valid_i      (core_req_valid_i),
    .core_req_ready_i      (core_req_ready_o),
    .core_req_part_i       (core_req_i.part),
    .core_req_op_i         (core_req_i.opcode),
    .io_req_valid_i        (io_req_valid_i),
    .io_req_ready_i        (io_req_ready_o),
    .io_req_part_i         (io_req_i.source_part),
    .core_data_valid_i     (core_data_valid_o),
    .io_rsp_valid_i        (io_rsp_valid_o),
    .snp_valid_i           (snp_valid_o),
    .axi_ar_valid_i        (axi_ar_valid_o),
    .axi_ar_ready_i        (axi_ar_ready_i),
    .axi_r_valid_i         (axi_r_valid_i),
    .axi_r_ready_i         (axi_r_ready_o),
    .axi_r_last_i          (axi_r_i.last),
    .axi_aw_valid_i        (axi_aw_valid_o),
    .axi_aw_ready_i        (axi_aw_ready_i),
    .axi_b_valid_i         (axi_b_valid_i),
    .axi_b_ready_i         (axi_b_ready_o),
    .event_valid_i         (event_valid_o),
    .event_err_i           (event_o.err),
    .error_dropped_i       (error_dropped_o != '0),
    .ingress_full_i        (u_ingress.free_count_q == '0),
    .tracker_free_i        (free_valid),
    .wb_buffer_full_i      (wb_free == '0),
    .pending_writes_full_i (u_mem_port.pending_full),
    .mem_write_queue_full_i(u_mem_port.u_w_queue.full_o),
    .mem_read_queue_full_i (u_mem_port.u_read_queue.full_o),
    .wb_write_queue_full_i (u_mem_port.u_wb_buffer.u_write_queue.full_o),
    .snoop_queue_full_i    (u_directory.u_snoop_fifo.full_o),
    .hit_line_queue_full_i (u_rsp_out.u_hit_line_fifo.full_o),
    .hit_info_queue_full_i (u_rsp_out.u_hit_info_fifo.full_o),
    .rsp_queue_full_i      (u_rsp_out.u_rsp_fifo.full_o),
    .pull_queue_full_i     (u_rsp_out.u_pull_fifo.full_o),
    .delete_queue_full_i   (u_delete.u_queue.full_o),
    .maint_queue_full_i    (u_core.u_maint.u_del_queue.full_o),
    .suspect_table_full_i  (&u_suspect.valid_q),
    .pool_empty_i          (u_core.u_pipe.u_pool_port.u_pool.free_q == '0),
    .upgrade_start_i       (u_core.u_pipe.u_decide.commit_lookup && u_core.u_pipe.u_decide.unique_op &&
                            u_core.u_pipe.u_decide.hit && u_core.u_pipe.u_decide.snoop &&
                            u_core.u_pipe.u_decide.entry.dir_mode == kls_pkg::DirPool),
    .upgrade_tracker_i     (u_core.u_pipe.u_decide.s3_q.op.tracker),
    .acks_done_valid_i     (acks_done_valid),
    .acks_done_tracker_i   (acks_done_trk),
    .pool_available_i      (pool_available),
    .pool_fallback_i       (u_core.u_pipe.u_decide.commit &&
                            u_core.u_pipe.u_decide.s3_q.op.op == kls_pkg::ReqReadShared &&
                            u_core.u_pipe.u_decide.entry.valid &&
                            u_core.u_pipe.u_decide.entry.dir_mode == kls_pkg::DirOwner &&
                            u_core.u_pipe.u_decide.entry_write &&
                            u_core.u_pipe.u_decide.entry_next.dir_mode == kls_pkg::DirCluster &&
                            u_core.u_pipe.u_decide.entry.part == u_core.u_pipe.u_decide.s3_q.op.part),
    .delete_retry_i        (u_core.u_pipe.u_decide.s3_q.valid && u_core.u_pipe.u_decide.delete_retry),
    .acks_pending_i        (u_directory.pending_q)
);
