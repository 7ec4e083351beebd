+incdir+rtl
-f rtl/lib/kls_lib.f
rtl/kls_pkg.sv
rtl/kls_core_pkg.sv
rtl/kls_suspect.sv
syn/pnr/kls_suspect_full.sv
