+incdir+dv/tb
-f rtl/kls_llc_small.f
dv/tb/kls_tb_small_window.sv
