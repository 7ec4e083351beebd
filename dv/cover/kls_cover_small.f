-f dv/tb/kls_tb_small.f
dv/cover/kls_cover_decide.sv
dv/cover/kls_cover_slice.sv
dv/cover/kls_cover_bind.sv
