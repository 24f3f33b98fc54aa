-F rtl/rp_tm.f
-GNUM_PORTS=4
-GQUEUES_PER_PORT=2
-GCLASS_GROUPS=1
-GNUM_CELLS=32
-GCOPY_ENTRIES=8
-GBUILD=2
