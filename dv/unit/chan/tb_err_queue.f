+incdir+rtl
+incdir+dv/unit/lib
rtl/kls_pkg.sv
-f rtl/lib/kls_lib.f
rtl/kls_err_queue.sv
dv/unit/chan/tb_err_queue.sv
