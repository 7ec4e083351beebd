+incdir+rtl
rtl/kls_pkg.sv
rtl/lib/kls_lib_pkg.sv
rtl/lib/kls_fifo.sv
rtl/top/kls_llc_small_pkg.sv
rtl/kls_line_buf.sv
rtl/kls_wb_buffer.sv
rtl/kls_mem_port.sv
dv/unit/mem/tb_kls_mem_port.sv
