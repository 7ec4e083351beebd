+incdir+rtl
-f rtl/lib/kls_lib.f
rtl/kls_pkg.sv
rtl/kls_core_pkg.sv
rtl/top/kls_llc_full_pkg.sv
rtl/kls_wb_buffer.sv
rtl/kls_mem_port.sv
syn/pnr/kls_mem_port_full.sv
