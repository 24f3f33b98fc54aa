dv/lkp/tlm/rp_lkp_types_pkg.sv
dv/lkp/tlm/rp_lkp_acl_pkg.sv
dv/lkp/tlm/tb_lkp_acl_tables.sv
