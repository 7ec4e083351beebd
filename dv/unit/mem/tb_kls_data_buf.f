+incdir+rtl
+incdir+dv/unit/lib
rtl/kls_pkg.sv
rtl/lib/kls_lib_pkg.sv
rtl/lib/kls_secded_enc.sv
rtl/lib/kls_secded_dec.sv
rtl/lib/kls_fifo.sv
rtl/lib/kls_ram_1r1w.sv
-f rtl/lib/macros/kls_macros.f
rtl/kls_data_buf.sv
dv/unit/mem/tb_kls_data_buf.sv
