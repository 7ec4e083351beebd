+incdir+rtl
+incdir+dv/unit/lib
rtl/kls_pkg.sv
rtl/kls_wb_bound.sv
dv/unit/core/tb_wb_bound.sv
