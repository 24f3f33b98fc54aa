// ============================================================================
// rp_lkp_model_pkg.sv : lookup reference model of the whole block
// ============================================================================
`include "rp_lkp_defs.vh"

package rp_lkp_model_pkg;
  import rp_lkp_types_pkg::*;
  import rp_lkp_route_pkg::*;
  import rp_lkp_acl_pkg::*;

  class rp_lkp_model;
    rp_lkp_route_model route;
    rp_lkp_acl_model acl;
    int unsigned vrfs;

    function new(int unsigned vrfs = 16);
      this.vrfs = vrfs;
      route = new();
      acl = new();
    endfunction

    // Expected result of a key that took its head slot after n commands
    function lkp_result_t lookup(lkp_key_t key, int unsigned n);
      lkp_result_t result;
      lkp_key_t walk;
      bit [3:0] vrf;

      // IPv4 keys lose the upper address bits in the head
      walk = key;
      if (walk.family == `RP_LKP_FAMILY_IPV4) begin
        walk.src[127:32] = '0;
        walk.dst[127:32] = '0;
      end
      vrf = 4'(walk.vrf % vrfs);

      result.tag = key.tag;
      route.lookup(walk.family, vrf, walk.dst, n, result.route_hit, result.route_len,
                   result.route_data);
      acl.lookup(walk, n, result.acl_hit, result.acl_rule, result.acl_action);
      result.error = 0;
      result.seq   = n[7:0];
      return result;
    endfunction
  endclass

endpackage
