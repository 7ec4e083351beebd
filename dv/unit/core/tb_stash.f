+incdir+rtl
+incdir+dv/unit/lib
rtl/kls_pkg.sv
rtl/kls_stash.sv
dv/unit/core/tb_stash.sv
