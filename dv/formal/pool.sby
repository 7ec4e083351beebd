[options]
mode bmc
depth 10

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS kls_lib_pkg.sv kls_pkg.sv kls_secded_enc.sv kls_formal_secded_dec.sv kls_ram_1r1w.sv kls_pool.sv kls_pool_credit.sv kls_formal_pool.sv --top kls_formal_pool
prep -top kls_formal_pool

[files]
../../rtl/lib/kls_lib_pkg.sv
../../rtl/kls_pkg.sv
../../rtl/lib/kls_secded_enc.sv
kls_formal_secded_dec.sv
../../rtl/lib/kls_ram_1r1w.sv
../../rtl/kls_pool.sv
../../rtl/kls_pool_credit.sv
kls_formal_pool.sv
