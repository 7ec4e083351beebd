+incdir+rtl
+incdir+dv/unit/lib
rtl/kls_pkg.sv
-f rtl/lib/kls_lib.f
rtl/kls_io_rsp.sv
dv/unit/chan/tb_io_rsp.sv
