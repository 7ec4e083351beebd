[options]
mode bmc
depth 9

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS kls_lib_pkg.sv kls_pkg.sv kls_wdrr.sv kls_ingress_account.sv kls_ingress.sv kls_formal_ingress.sv --top kls_formal_ingress
prep -top kls_formal_ingress

[files]
../../rtl/lib/kls_lib_pkg.sv
../../rtl/kls_pkg.sv
../../rtl/kls_types.svh
../../rtl/kls_wdrr.sv
../../rtl/kls_ingress_account.sv
../../rtl/kls_ingress.sv
kls_formal_ingress.sv
