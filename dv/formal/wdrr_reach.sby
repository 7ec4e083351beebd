[options]
mode cover
depth 40

[engines]
smtbmc

[script]
read_slang -D SYNTHESIS kls_pkg.sv kls_wdrr.sv kls_formal_wdrr.sv --top kls_formal_wdrr -G Bound=10 -G Reach=1
prep -top kls_formal_wdrr

[files]
../../rtl/kls_pkg.sv
../../rtl/kls_wdrr.sv
kls_formal_wdrr.sv
