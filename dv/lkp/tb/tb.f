+incdir+rtl
+incdir+dv/lkp/tb
-f rtl/lkp_default.f
-F dv/models/models.f
dv/lkp/tlm/rp_lkp_types_pkg.sv
dv/lkp/tlm/rp_lkp_route_pkg.sv
dv/lkp/tlm/rp_lkp_acl_pkg.sv
dv/lkp/tlm/rp_lkp_model_pkg.sv
dv/lkp/checkers/rp_lkp_cover_pkg.sv
dv/lkp/checkers/rp_lkp_chk.sv
dv/lkp/checkers/rp_lkp_head_chk.sv
dv/lkp/checkers/rp_lkp_trie_chk.sv
dv/lkp/checkers/rp_lkp_acl_chk.sv
dv/lkp/checkers/rp_lkp_rule_chk.sv
dv/lkp/checkers/rp_lkp_upd_chk.sv
dv/lkp/checkers/rp_lkp_out_chk.sv
dv/lkp/tb/rp_lkp_tb_pkg.sv
dv/lkp/tb/rp_lkp_tb_mgr_pkg.sv
dv/lkp/tb/rp_lkp_tb_ram_watch.sv
dv/lkp/tb/rp_lkp_tb_apb.sv
dv/lkp/tb/rp_lkp_tb_keys.sv
dv/lkp/tb/rp_lkp_tb_results.sv
dv/lkp/tb/tb_lkp.sv
