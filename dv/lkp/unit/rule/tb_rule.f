+incdir+rtl
rtl/rp_ram_sp.v
rtl/rp_lkp_rule_match.v
rtl/rp_lkp_rule.v
-F dv/models/models.f
dv/lkp/tlm/rp_lkp_types_pkg.sv
dv/lkp/checkers/rp_lkp_rule_chk.sv
dv/lkp/unit/rule/tb_rule.sv
