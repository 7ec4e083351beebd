+incdir+rtl
+incdir+dv/unit/lib
rtl/kls_pkg.sv
-f rtl/lib/kls_lib.f
rtl/kls_regs_events.sv
rtl/kls_regs_slice.sv
rtl/kls_regs.sv
dv/unit/front/tb_regs.sv
dv/unit/front/tb_regs_full.sv
