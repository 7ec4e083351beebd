+incdir+rtl
+incdir+dv/unit/lib
rtl/kls_pkg.sv
-f rtl/lib/kls_lib.f
rtl/kls_delete.sv
dv/unit/front/tb_delete.sv
