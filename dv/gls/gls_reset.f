+incdir+rtl
build/gls/rp_tm_gates.v
dv/gls/rp_gls_pfcwd.sv
dv/gls/rp_tm.sv
-F dv/models/models.f
dv/gls/tb_gls_reset.sv
