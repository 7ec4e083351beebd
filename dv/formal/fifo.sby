[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS kls_lib_pkg.sv kls_fifo.sv kls_formal_fifo.sv --top kls_formal_fifo
prep -top kls_formal_fifo

[files]
../../rtl/lib/kls_lib_pkg.sv
../../rtl/lib/kls_fifo.sv
kls_formal_fifo.sv
