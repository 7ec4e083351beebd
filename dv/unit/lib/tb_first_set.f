-f rtl/lib/kls_lib.f
dv/unit/lib/tb_first_set.sv
