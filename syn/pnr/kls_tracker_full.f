+incdir+rtl
-f rtl/lib/kls_lib.f
rtl/kls_pkg.sv
rtl/kls_core_pkg.sv
rtl/top/kls_llc_full_pkg.sv
rtl/kls_tracker_order.sv
rtl/kls_tracker_send.sv
rtl/kls_tracker_wb.sv
rtl/kls_tracker.sv
syn/pnr/kls_tracker_full.sv
