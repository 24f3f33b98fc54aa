+incdir+rtl
rtl/rp_ram_sp.v
rtl/rp_fifo.v
rtl/rp_reg_slice.v
rtl/rp_qmgr_queue.v
rtl/rp_qmgr_prefetch.v
rtl/rp_qmgr_flush.v
rtl/rp_qmgr.v
-F dv/models/models.f
dv/checkers/rp_cover_pkg.sv
dv/checkers/rp_chk_pkg.sv
dv/checkers/rp_qmgr_chk.sv
dv/checkers/rp_qmgr_cover.sv
dv/unit/qmgr/tb_qmgr.sv
