rtl/lib/kls_lib_pkg.sv
rtl/lib/kls_secded_enc.sv
rtl/lib/kls_secded_dec.sv
rtl/lib/kls_ram_1rw.sv
rtl/lib/kls_ram_1r1w.sv
rtl/lib/kls_fifo.sv
rtl/lib/kls_rst_sync.sv
rtl/lib/kls_first_set.sv
