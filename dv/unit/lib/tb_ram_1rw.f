-f rtl/lib/kls_lib.f
dv/unit/lib/tb_ram_1rw.sv
