+incdir+rtl
+incdir+dv/unit/lib
rtl/kls_pkg.sv
rtl/kls_core_pkg.sv
-f rtl/lib/kls_lib.f
rtl/kls_maint.sv
dv/unit/front/tb_maint_queue.sv
