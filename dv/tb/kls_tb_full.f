+incdir+dv/tb
-f rtl/kls_llc_full.f
dv/tb/kls_tb_full.sv
