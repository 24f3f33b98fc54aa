-F rtl/rp_tm.f
-GNUM_PORTS=4
-GQUEUES_PER_PORT=16
-GCLASS_GROUPS=4
-GBUILD=1
