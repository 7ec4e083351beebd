+incdir+rtl
-f rtl/lib/kls_lib.f
rtl/kls_pkg.sv
rtl/kls_core_pkg.sv
rtl/top/kls_llc_full_pkg.sv
rtl/kls_io_wdata.sv
syn/pnr/kls_io_wdata_full.sv
