+incdir+rtl
dv/lkp/tlm/rp_lkp_types_pkg.sv
dv/lkp/tlm/rp_lkp_route_pkg.sv
dv/lkp/tlm/tb_lkp_tables.sv
