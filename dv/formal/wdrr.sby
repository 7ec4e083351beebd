[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS kls_pkg.sv kls_wdrr.sv kls_formal_wdrr.sv --top kls_formal_wdrr -G Bound=11
prep -top kls_formal_wdrr

[files]
../../rtl/kls_pkg.sv
../../rtl/kls_wdrr.sv
kls_formal_wdrr.sv
