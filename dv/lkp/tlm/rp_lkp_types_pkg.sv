// ============================================================================
// rp_lkp_types_pkg.sv : lookup keys, results, rules and table operations
// ============================================================================

package rp_lkp_types_pkg;

  // ==========================================================================
  // Build
  // ==========================================================================
  typedef struct {
    int unsigned vrfs;
    int unsigned trie_levels;
    int unsigned trie_depth[11];
    int unsigned result_depth;
    int unsigned acl_levels;
    int unsigned acl_depth[8];
    int unsigned buckets;
  } lkp_build_t;

  // ==========================================================================
  // Keys and results
  // ==========================================================================
  typedef struct {
    bit [15:0]  tag;
    bit         family;
    bit [3:0]   vrf;
    bit [127:0] src;
    bit [127:0] dst;
    bit [7:0]   proto;
    bit [15:0]  sport;
    bit [15:0]  dport;
    bit         l4_valid;
    bit [5:0]   dscp;
    bit [7:0]   flags;
    bit [4:0]   port;
  } lkp_key_t;

  typedef struct {
    bit [15:0] tag;
    bit        route_hit;
    bit [7:0]  route_len;
    bit [15:0] route_data;
    bit        acl_hit;
    bit [11:0] acl_rule;
    bit [15:0] acl_action;
    bit        error;
    bit [7:0]  seq;
  } lkp_result_t;

  // ==========================================================================
  // Routes and rules
  // ==========================================================================
  typedef struct {
    bit         family;
    bit [3:0]   vrf;
    bit [127:0] prefix;
    int         len;
    bit [15:0]  data;
  } lkp_route_t;

  typedef struct {
    bit [11:0]  id;
    bit [15:0]  prio;
    bit [15:0]  action;
    bit         family;
    bit         l4_required;
    bit [127:0] src;
    int         src_len;
    bit [127:0] dst;
    int         dst_len;
    bit [7:0]   proto;
    bit [7:0]   proto_mask;
    bit [15:0]  sport_lo;
    bit [15:0]  sport_hi;
    bit [15:0]  dport_lo;
    bit [15:0]  dport_hi;
    bit [5:0]   dscp;
    bit [5:0]   dscp_mask;
    bit [7:0]   flags;
    bit [7:0]   flags_mask;
    bit [4:0]   port;
    bit [4:0]   port_mask;
  } lkp_rule_t;

  // ==========================================================================
  // Table operations, played in order through the register bus
  // ==========================================================================
  typedef enum {
    LKP_OP_STAGE,
    LKP_OP_CMD,
    LKP_OP_ROOT
  } lkp_op_kind_t;

  typedef struct {
    lkp_op_kind_t kind;
    bit [447:0]   data;
    bit [1:0]     cmd_op;
    bit [4:0]     ram;
    bit [15:0]    addr;
    bit [11:0]    reg_offset;
    bit [31:0]    reg_value;
    bit           visible;
  } lkp_op_t;

endpackage
