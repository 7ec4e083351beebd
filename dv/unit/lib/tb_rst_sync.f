-f rtl/lib/kls_lib.f
dv/unit/lib/tb_rst_sync.sv
