+incdir+rtl
rtl/kls_pkg.sv
-f rtl/lib/kls_lib.f
rtl/kls_rsp_out.sv
dv/unit/chan/tb_rsp_out.sv
