+incdir+rtl
-f rtl/lib/kls_lib.f
rtl/kls_pkg.sv
rtl/kls_core_pkg.sv
rtl/kls_err_queue.sv
syn/pnr/kls_err_queue_full.sv
