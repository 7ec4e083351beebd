+incdir+rtl
rtl/kls_pkg.sv
-f rtl/lib/kls_lib.f
rtl/kls_directory.sv
dv/unit/chan/tb_directory.sv
