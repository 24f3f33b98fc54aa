+incdir+.
rp_ram_sp.v
rp_lkp_head.v
rp_lkp_popcount.v
rp_lkp_trie_level.v
rp_lkp_trie.v
rp_lkp_acl_level.v
rp_lkp_acl.v
rp_lkp_rule_match.v
rp_lkp_rule.v
rp_lkp_upd.v
rp_lkp_out.v
rp_lkp_csr.v
rp_lkp.v
