+incdir+rtl
+incdir+dv/unit/lib
rtl/kls_pkg.sv
rtl/kls_suspect.sv
dv/unit/front/tb_suspect.sv
