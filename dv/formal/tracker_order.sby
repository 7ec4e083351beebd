[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS kls_pkg.sv kls_lib_pkg.sv kls_first_set.sv kls_tracker_order.sv kls_formal_tracker_order.sv --top kls_formal_tracker_order
prep -top kls_formal_tracker_order

[files]
../../rtl/kls_pkg.sv
../../rtl/kls_types.svh
../../rtl/kls_core_types.svh
../../rtl/lib/kls_lib_pkg.sv
../../rtl/lib/kls_first_set.sv
../../rtl/kls_tracker_order.sv
kls_formal_tracker_order.sv
