+incdir+rtl
+incdir+dv/tb
+define+RP_TB_GATES
build/gls/rp_tm_gates.v
dv/gls/rp_gls_pfcwd.sv
dv/gls/rp_tm.sv
-F dv/models/models.f
dv/checkers/rp_cover_pkg.sv
dv/tlm/rp_tm_model_pkg.sv
dv/tb/rp_tb_pkg.sv
dv/tb/rp_tb_regs_pkg.sv
dv/tb/rp_tb_ingress.sv
dv/tb/rp_tb_mac.sv
dv/tb/rp_tb_apb.sv
dv/tb/tb.sv
