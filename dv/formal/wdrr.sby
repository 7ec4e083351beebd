# known-issue: with weights 4:2:1:1 a partition that refills its queue after its boost of the round waits past 16 cycles
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS kls_pkg.sv kls_wdrr.sv kls_formal_wdrr.sv --top kls_formal_wdrr
prep -top kls_formal_wdrr

[files]
../../rtl/kls_pkg.sv
../../rtl/kls_wdrr.sv
kls_formal_wdrr.sv
