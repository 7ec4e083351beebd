[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS kls_pkg.sv kls_core_pkg.sv kls_partition.sv kls_formal_partition.sv --top kls_formal_partition
prep -top kls_formal_partition

[files]
../../rtl/kls_pkg.sv
../../rtl/kls_core_pkg.sv
../../rtl/kls_types.svh
../../rtl/kls_core_types.svh
../../rtl/kls_partition.sv
kls_formal_partition.sv
