+incdir+rtl
+incdir+dv/unit/lib
rtl/kls_pkg.sv
-f rtl/lib/kls_lib.f
rtl/kls_wdrr.sv
rtl/kls_ingress_account.sv
rtl/kls_ingress.sv
dv/unit/front/tb_wdrr_share.sv
