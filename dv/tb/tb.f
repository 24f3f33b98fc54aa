+incdir+rtl
+incdir+dv/tb
-F rtl/rp_tm.f
-F dv/models/models.f
dv/checkers/rp_cover_pkg.sv
dv/checkers/rp_chk_pkg.sv
dv/checkers/rp_admit_chk.sv
dv/checkers/rp_admit_grp_chk.sv
dv/checkers/rp_admit_queue_chk.sv
dv/checkers/rp_admit_copy_chk.sv
dv/checkers/rp_bufmgr_chk.sv
dv/checkers/rp_wbuf_chk.sv
dv/checkers/rp_fifo_chk.sv
dv/checkers/rp_mcast_chk.sv
dv/checkers/rp_qmgr_chk.sv
dv/checkers/rp_deq_chk.sv
dv/checkers/rp_sched_chk.sv
dv/checkers/rp_sched_cal_chk.sv
dv/checkers/rp_pfcwd_chk.sv
dv/checkers/rp_csr_chk.sv
dv/checkers/rp_csr_count_chk.sv
dv/checkers/rp_tm_chk.sv
dv/checkers/rp_freelist_prop_chk.sv
dv/checkers/rp_tm_prop_chk.sv
dv/checkers/rp_admit_cover.sv
dv/checkers/rp_bufmgr_cover.sv
dv/checkers/rp_bufmgr_desc_cover.sv
dv/checkers/rp_bufmgr_grant_cover.sv
dv/checkers/rp_mcast_cover.sv
dv/checkers/rp_qmgr_cover.sv
dv/checkers/rp_sched_cover.sv
dv/checkers/rp_pfcwd_cover.sv
dv/checkers/rp_csr_cover.sv
dv/checkers/rp_csr_count_cover.sv
dv/checkers/rp_tm_cover.sv
dv/tlm/rp_tm_model_pkg.sv
dv/tb/rp_tb_pkg.sv
dv/tb/rp_tb_regs_pkg.sv
dv/tb/rp_tb_ingress.sv
dv/tb/rp_tb_mac.sv
dv/tb/rp_tb_apb.sv
dv/tb/tb.sv
