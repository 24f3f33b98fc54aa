-F rtl/rp_tm.f
