-f rtl/lib/kls_lib.f
dv/unit/lib/tb_secded.sv
