[options]
mode cover
depth 26

[engines]
smtbmc

[script]
read_slang -D SYNTHESIS kls_pkg.sv kls_wdrr.sv kls_formal_wdrr.sv --top kls_formal_wdrr -G Idle=0 -G Bound=16 -G FixedWeights=1 -G Reach=1
prep -top kls_formal_wdrr

[files]
../../rtl/kls_pkg.sv
../../rtl/kls_wdrr.sv
kls_formal_wdrr.sv
