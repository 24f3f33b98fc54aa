+incdir+rtl
rtl/rp_ram_sp.v
rtl/rp_csr_counter.v
rtl/rp_csr_queue.v
rtl/rp_csr_ram.v
rtl/rp_csr_count.v
rtl/rp_csr_config.v
rtl/rp_csr_events.v
rtl/rp_csr.v
-F dv/models/models.f
dv/checkers/rp_cover_pkg.sv
dv/checkers/rp_chk_pkg.sv
dv/checkers/rp_csr_chk.sv
dv/checkers/rp_csr_count_chk.sv
dv/checkers/rp_csr_count_cover.sv
dv/unit/csr/tb_csr.sv
