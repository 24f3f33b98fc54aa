+incdir+rtl
rtl/rp_ram_sp.v
rtl/rp_fifo.v
rtl/rp_reg_slice.v
rtl/rp_free_cache.v
rtl/rp_bank_read.v
rtl/rp_wbuf.v
rtl/rp_bufmgr_freelist.v
rtl/rp_bufmgr_link.v
rtl/rp_bufmgr_desc.v
rtl/rp_bufmgr_grant.v
rtl/rp_bufmgr_walker.v
rtl/rp_bufmgr.v
-F dv/models/models.f
dv/checkers/rp_cover_pkg.sv
dv/checkers/rp_chk_pkg.sv
dv/checkers/rp_bufmgr_chk.sv
dv/checkers/rp_freelist_prop_chk.sv
dv/checkers/rp_wbuf_chk.sv
dv/checkers/rp_fifo_chk.sv
dv/checkers/rp_bufmgr_desc_cover.sv
dv/checkers/rp_bufmgr_grant_cover.sv
dv/unit/bufmgr/tb_bufmgr.sv
