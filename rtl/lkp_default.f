-F rtl/rp_lkp.f
