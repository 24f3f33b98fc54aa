+incdir+rtl
rtl/rp_ram_sp.v
rtl/rp_lkp_popcount.v
rtl/rp_lkp_trie_level.v
-F dv/models/models.f
dv/lkp/unit/trie/tb_lkp_trie_level.sv
