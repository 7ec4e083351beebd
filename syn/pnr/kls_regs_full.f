+incdir+rtl
-f rtl/lib/kls_lib.f
rtl/kls_pkg.sv
rtl/kls_core_pkg.sv
rtl/top/kls_llc_full_pkg.sv
rtl/kls_regs_events.sv
rtl/kls_regs_slice.sv
rtl/kls_regs.sv
syn/pnr/kls_regs_full.sv
