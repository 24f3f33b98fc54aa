+incdir+rtl
dv/lkp/tlm/rp_lkp_types_pkg.sv
dv/lkp/tlm/rp_lkp_route_pkg.sv
dv/lkp/tlm/rp_lkp_acl_pkg.sv
dv/lkp/tlm/rp_lkp_capacity.sv
