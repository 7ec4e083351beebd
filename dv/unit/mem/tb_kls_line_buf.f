+incdir+rtl
+incdir+dv/unit/lib
rtl/kls_pkg.sv
rtl/lib/kls_lib_pkg.sv
rtl/kls_line_buf.sv
dv/unit/mem/tb_kls_line_buf.sv
