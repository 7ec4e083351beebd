+incdir+rtl
-f rtl/lib/kls_lib.f
rtl/kls_pkg.sv
rtl/kls_core_pkg.sv
syn/pnr/kls_llc_reduced_pkg.sv
rtl/kls_wdrr.sv
rtl/kls_ingress_account.sv
rtl/kls_ingress.sv
rtl/kls_partition.sv
rtl/kls_stash.sv
rtl/kls_dir_decide.sv
rtl/kls_pool.sv
rtl/kls_pool_credit.sv
rtl/kls_pool_port.sv
rtl/kls_tag_arrays.sv
rtl/kls_tag_hazard.sv
rtl/kls_tag_decide.sv
rtl/kls_wb_bound.sv
rtl/kls_tag_pipe.sv
rtl/kls_tracker_order.sv
rtl/kls_tracker_wb.sv
rtl/kls_tracker_send.sv
rtl/kls_tracker.sv
rtl/kls_maint.sv
rtl/kls_core.sv
rtl/kls_data_array.sv
rtl/kls_data_buf.sv
rtl/kls_line_buf.sv
rtl/kls_io_wdata.sv
rtl/kls_io_rsp.sv
rtl/kls_wb_buffer.sv
rtl/kls_mem_port.sv
rtl/kls_directory.sv
rtl/kls_rsp_out.sv
rtl/kls_delete.sv
rtl/kls_suspect.sv
rtl/kls_regs_events.sv
rtl/kls_regs_slice.sv
rtl/kls_regs.sv
rtl/kls_err_queue.sv
rtl/kls_slice.sv
rtl/kls_llc.sv
syn/pnr/kls_llc_reduced.sv
