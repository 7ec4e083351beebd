+incdir+rtl
-f rtl/lib/kls_lib.f
rtl/kls_pkg.sv
rtl/kls_core_pkg.sv
rtl/kls_tag_arrays.sv
syn/pnr/kls_tag_arrays_full.sv
