rp_sim_stats.sv
fakeram7_2048x39.sv
rp_regfile_model.sv
fakeregfile_128x64.sv
fakeregfile_64x64.sv
