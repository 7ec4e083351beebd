[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS kls_pkg.sv kls_tracker_order.sv kls_formal_tracker_order.sv --top kls_formal_tracker_order
prep -top kls_formal_tracker_order

[files]
../../rtl/kls_pkg.sv
../../rtl/kls_types.svh
../../rtl/kls_core_types.svh
../../rtl/kls_tracker_order.sv
kls_formal_tracker_order.sv
