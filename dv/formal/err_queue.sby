[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS kls_lib_pkg.sv kls_err_queue.sv kls_formal_err_queue.sv --top kls_formal_err_queue
prep -top kls_formal_err_queue

[files]
../../rtl/lib/kls_lib_pkg.sv
../../rtl/kls_err_queue.sv
kls_formal_err_queue.sv
