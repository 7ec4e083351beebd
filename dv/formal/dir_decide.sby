[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS kls_pkg.sv kls_dir_decide.sv kls_formal_dir_decide.sv --top kls_formal_dir_decide
prep -top kls_formal_dir_decide

[files]
../../rtl/kls_pkg.sv
../../rtl/kls_types.svh
../../rtl/kls_dir_decide.sv
kls_formal_dir_decide.sv
