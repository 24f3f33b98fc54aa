+incdir+rtl
rtl/rp_ram_sp.v
rtl/rp_lkp_popcount.v
rtl/rp_lkp_trie_level.v
rtl/rp_lkp_trie.v
-F dv/models/models.f
dv/lkp/checkers/rp_lkp_trie_chk.sv
dv/lkp/unit/trie/tb_lkp_trie.sv
