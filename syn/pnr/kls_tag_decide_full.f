+incdir+rtl
-f rtl/lib/kls_lib.f
rtl/kls_pkg.sv
rtl/kls_core_pkg.sv
rtl/top/kls_llc_full_pkg.sv
rtl/kls_partition.sv
rtl/kls_dir_decide.sv
rtl/kls_tag_hazard.sv
rtl/kls_tag_decide.sv
syn/pnr/kls_tag_decide_full.sv
