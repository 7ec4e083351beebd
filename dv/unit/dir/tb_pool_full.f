+incdir+rtl
+incdir+dv/unit/lib
rtl/kls_pkg.sv
-f rtl/lib/kls_lib.f
rtl/kls_pool.sv
rtl/kls_pool_credit.sv
dv/unit/dir/tb_pool.sv
dv/unit/dir/tb_pool_full.sv
