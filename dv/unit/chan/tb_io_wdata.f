+incdir+rtl
+incdir+dv/unit/lib
rtl/kls_pkg.sv
rtl/kls_io_wdata.sv
dv/unit/chan/tb_io_wdata.sv
