// ============================================================================
// rp_lkp_tb_mgr_pkg.sv : table managers and full model for the testbench
// ============================================================================

package rp_lkp_tb_mgr_pkg;

  import rp_lkp_types_pkg::*;
  import rp_lkp_tb_pkg::*;
  import rp_lkp_route_pkg::*;
  import rp_lkp_acl_pkg::*;
  import rp_lkp_model_pkg::*;

  // Model of the whole block with the managers that feed it
  class rp_lkp_tb_full extends rp_lkp_ref;
    rp_lkp_model        model;
    rp_lkp_trie_manager trie;
    rp_lkp_acl_manager  acl;

    function new(lkp_build_t build);
      model = new(build.vrfs);
      trie  = new(build);
      acl   = new(build);
    endfunction

    virtual function lkp_result_t lookup(lkp_key_t key, int unsigned n);
      return model.lookup(key, n);
    endfunction
  endclass

  class rp_lkp_tb_full_update extends rp_lkp_update;
    rp_lkp_model model;

    function new(rp_lkp_model model);
      super.new();
      this.model = model;
    endfunction

    virtual function void apply(int unsigned n);
      visible_n = n;
      foreach (route_remove[i]) model.route.remove(n, route_remove[i]);
      foreach (route_add[i]) model.route.add(n, route_add[i]);
      foreach (rule_remove[i]) model.acl.remove(n, rule_remove[i]);
      foreach (rule_add[i]) model.acl.add(n, rule_add[i]);
      for (int f = 0; f < 2; f++)
      if (set_default[f]) model.acl.set_default(n, 1'(f), default_action[f]);
    endfunction
  endclass

  function automatic void route_list(int seed, ref lkp_route_t routes[$]);
    generate_routes(seed, routes);
  endfunction

  function automatic void rule_list(int seed, ref lkp_rule_t rules[$]);
    generate_rules(seed, rules);
  endfunction

endpackage
