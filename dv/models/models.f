rp_sim_stats.sv
fakeram7_2048x39.sv
