+incdir+rtl
-f rtl/lib/kls_lib.f
rtl/kls_pkg.sv
rtl/kls_core_pkg.sv
rtl/kls_wb_bound.sv
syn/pnr/kls_wb_bound_full.sv
