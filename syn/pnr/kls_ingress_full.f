+incdir+rtl
-f rtl/lib/kls_lib.f
rtl/kls_pkg.sv
rtl/kls_core_pkg.sv
rtl/top/kls_llc_full_pkg.sv
rtl/kls_wdrr.sv
rtl/kls_ingress_account.sv
rtl/kls_ingress.sv
syn/pnr/kls_ingress_full.sv
