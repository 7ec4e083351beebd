+incdir+rtl
rtl/kls_pkg.sv
rtl/kls_core_pkg.sv
-f rtl/lib/kls_lib.f
rtl/top/kls_llc_small_pkg.sv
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
dv/unit/core/tb_core.sv
