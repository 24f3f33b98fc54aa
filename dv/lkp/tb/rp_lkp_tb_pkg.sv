// ============================================================================
// rp_lkp_tb_pkg.sv : lookup testbench state, model and table builder
// ============================================================================
`include "rp_lkp_defs.vh"

package rp_lkp_tb_pkg;

  import rp_lkp_types_pkg::*;

  // ==========================================================================
  // Default build
  // ==========================================================================
  // verilog_format: off
  localparam int VRFS         = 16;
  localparam int TRIE_LEVELS  = 11;
  localparam int ACL_LEVELS   = 8;
  localparam int TRIE_STAGES  = 3 * TRIE_LEVELS + 2;
  localparam int LATENCY      = TRIE_STAGES + 3;
  localparam int FIFO_DEPTH   = LATENCY + 4;
  localparam int QUEUE_DEPTH  = 4;
  localparam int FORCE_WAIT   = 16;
  localparam int V4_LAST      = 5;
  localparam int V6_LAST      = 10;
  localparam int RAM_RESULT   = 16;
  localparam int RAM_SLOT0    = 20;
  localparam int RAM_ACL0     = 24;
  // verilog_format: on

  // RAM sizes, copied from the block's parameters at time 0
  int unsigned trie_depths[TRIE_LEVELS];
  int unsigned acl_depths[ACL_LEVELS];
  int unsigned result_depth;
  int unsigned buckets;

  function automatic int unsigned trie_depth(int level);
    return (level >= 0 && level < TRIE_LEVELS) ? trie_depths[level] : 0;
  endfunction

  function automatic int unsigned acl_depth(int level);
    return (level >= 0 && level < ACL_LEVELS) ? acl_depths[level] : 0;
  endfunction

  // Words of a RAM by its number, 0 for a number out of range
  function automatic int unsigned ram_depth(int ram);
    if (ram < TRIE_LEVELS) return trie_depth(ram);
    if (ram == RAM_RESULT) return result_depth;
    if (ram >= RAM_SLOT0 && ram < RAM_SLOT0 + 4) return buckets;
    if (ram >= RAM_ACL0 && ram < RAM_ACL0 + ACL_LEVELS) return acl_depth(ram - RAM_ACL0);
    return 0;
  endfunction

  function automatic lkp_build_t default_build();
    lkp_build_t build;
    build.vrfs = VRFS;
    build.trie_levels = TRIE_LEVELS;
    for (int k = 0; k < 11; k++) build.trie_depth[k] = trie_depth(k);
    build.result_depth = result_depth;
    build.acl_levels   = ACL_LEVELS;
    for (int k = 0; k < 8; k++) build.acl_depth[k] = acl_depth(k);
    build.buckets = buckets;
    return build;
  endfunction

  // ==========================================================================
  // Run state
  // ==========================================================================
  longint unsigned cycle;
  int errors;
  string test_name;

  // CMD writes queued since the last reset, and the bank software edits
  int unsigned cmd_pushed;
  bit active_bank;

  typedef struct {
    lkp_key_t        key;
    longint unsigned accepted;
    int unsigned     pushed;
    bit              has_expect;
    lkp_result_t     expected_result;
  } inflight_t;

  inflight_t inflight[$];

  function automatic void tb_error(string msg);
    errors++;
    if (errors <= 30) $display("[%0d] TB ERROR: %s", cycle, msg);
  endfunction

  function automatic int unsigned popcount(bit [127:0] value);
    int unsigned count = 0;
    for (int i = 0; i < 128; i++) count += value[i];
    return count;
  endfunction

  function automatic int rand_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit [127:0] rand128();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // ==========================================================================
  // Word formats
  // ==========================================================================
  function automatic bit [127:0] prefix_mask(bit family, int len);
    int width = family ? 128 : 32;
    bit [127:0] ones = '1;
    if (len <= 0) return '0;
    if (len > width) len = width;
    if (family) return ones << (128 - len);
    return (ones << (32 - len)) & 128'hFFFF_FFFF;
  endfunction

  function automatic bit [447:0] trie_node_word(bit [15:0] rbase, bit [15:0] cbase, bit [125:0] ibm,
                                                bit [63:0] ebm);
    bit [447:0] word = '0;
    word[`RP_LKP_TN_RBASE_LSB+:16] = rbase;
    word[`RP_LKP_TN_CBASE_LSB+:16] = cbase;
    word[`RP_LKP_TN_IBM_LSB+:126]  = ibm;
    word[`RP_LKP_TN_EBM_LSB+:64]   = ebm;
    return word;
  endfunction

  function automatic bit [447:0] acl_node_word(bit [1:0] kind, bit [15:0] addr, bit [8:0] offset,
                                               bit [2:0] width);
    bit [447:0] word = '0;
    word[`RP_LKP_AN_KIND_LSB+:2]   = kind;
    word[`RP_LKP_AN_ADDR_LSB+:16]  = addr;
    word[`RP_LKP_AN_OFFSET_LSB+:9] = offset;
    word[`RP_LKP_AN_WIDTH_LSB+:3]  = width;
    return word;
  endfunction

  function automatic bit [447:0] slot_word(lkp_rule_t rule, bit [1:0] live);
    bit [447:0] word = '0;
    word[`RP_LKP_SL_LIVE_LSB+:2]    = live;
    word[`RP_LKP_SL_FAMILY_LSB]     = rule.family;
    word[`RP_LKP_SL_L4REQ_LSB]      = rule.l4_required;
    word[`RP_LKP_SL_SLEN_LSB+:8]    = 8'(rule.src_len);
    word[`RP_LKP_SL_DLEN_LSB+:8]    = 8'(rule.dst_len);
    word[`RP_LKP_SL_SRC_LSB+:128]   = rule.src;
    word[`RP_LKP_SL_DST_LSB+:128]   = rule.dst;
    word[`RP_LKP_SL_PROTO_LSB+:8]   = rule.proto;
    word[`RP_LKP_SL_PMASK_LSB+:8]   = rule.proto_mask;
    word[`RP_LKP_SL_SPLO_LSB+:16]   = rule.sport_lo;
    word[`RP_LKP_SL_SPHI_LSB+:16]   = rule.sport_hi;
    word[`RP_LKP_SL_DPLO_LSB+:16]   = rule.dport_lo;
    word[`RP_LKP_SL_DPHI_LSB+:16]   = rule.dport_hi;
    word[`RP_LKP_SL_DSCP_LSB+:6]    = rule.dscp;
    word[`RP_LKP_SL_DMASK_LSB+:6]   = rule.dscp_mask;
    word[`RP_LKP_SL_FLAGS_LSB+:8]   = rule.flags;
    word[`RP_LKP_SL_FMASK_LSB+:8]   = rule.flags_mask;
    word[`RP_LKP_SL_PORT_LSB+:5]    = rule.port;
    word[`RP_LKP_SL_PTMASK_LSB+:5]  = rule.port_mask;
    word[`RP_LKP_SL_PRIO_LSB+:16]   = rule.prio;
    word[`RP_LKP_SL_RULE_LSB+:12]   = rule.id;
    word[`RP_LKP_SL_ACTION_LSB+:16] = rule.action;
    return word;
  endfunction

  // A rule that matches every key of one family
  function automatic lkp_rule_t wildcard_rule(bit family, bit [11:0] id, bit [15:0] prio,
                                              bit [15:0] action);
    lkp_rule_t rule;
    rule          = '{default: '0};
    rule.id       = id;
    rule.prio     = prio;
    rule.action   = action;
    rule.family   = family;
    rule.sport_hi = 16'hFFFF;
    rule.dport_hi = 16'hFFFF;
    return rule;
  endfunction

  // Bits of the ACL key that a rule fixes, and their values
  function automatic void rule_bits(lkp_rule_t rule, output bit [316:0] care,
                                    output bit [316:0] value);
    bit [127:0] upper = rule.family ? 128'h0 : ~128'hFFFF_FFFF;
    bit [127:0] smask = prefix_mask(rule.family, rule.src_len);
    bit [127:0] dmask = prefix_mask(rule.family, rule.dst_len);
    care = '0;
    value = '0;
    care[316] = 1'b1;
    value[316] = rule.family;
    care[`RP_LKP_AK_SRC_LSB+:128] = smask | upper;
    value[`RP_LKP_AK_SRC_LSB+:128] = rule.src & smask;
    care[`RP_LKP_AK_DST_LSB+:128] = dmask | upper;
    value[`RP_LKP_AK_DST_LSB+:128] = rule.dst & dmask;
    care[`RP_LKP_AK_PROTO_LSB+:8] = rule.proto_mask;
    value[`RP_LKP_AK_PROTO_LSB+:8] = rule.proto & rule.proto_mask;
    if (rule.sport_lo == rule.sport_hi) begin
      care[`RP_LKP_AK_SPORT_LSB+:16]  = '1;
      value[`RP_LKP_AK_SPORT_LSB+:16] = rule.sport_lo;
    end
    if (rule.dport_lo == rule.dport_hi) begin
      care[`RP_LKP_AK_DPORT_LSB+:16]  = '1;
      value[`RP_LKP_AK_DPORT_LSB+:16] = rule.dport_lo;
    end
    if (rule.l4_required) begin
      care[`RP_LKP_AK_L4V_LSB]  = 1'b1;
      value[`RP_LKP_AK_L4V_LSB] = 1'b1;
    end
    care[`RP_LKP_AK_DSCP_LSB+:6] = rule.dscp_mask;
    value[`RP_LKP_AK_DSCP_LSB+:6] = rule.dscp & rule.dscp_mask;
    care[`RP_LKP_AK_FLAGS_LSB+:8] = rule.flags_mask;
    value[`RP_LKP_AK_FLAGS_LSB+:8] = rule.flags & rule.flags_mask;
    care[`RP_LKP_AK_INPORT_LSB+:5] = rule.port_mask;
    value[`RP_LKP_AK_INPORT_LSB+:5] = rule.port & rule.port_mask;
  endfunction

  function automatic bit rule_matches(lkp_rule_t rule, lkp_key_t key);
    bit [127:0] src = key.family ? key.src : {96'h0, key.src[31:0]};
    bit [127:0] dst = key.family ? key.dst : {96'h0, key.dst[31:0]};
    bit [127:0] smask = prefix_mask(key.family, rule.src_len);
    bit [127:0] dmask = prefix_mask(key.family, rule.dst_len);
    if (rule.family != key.family) return 0;
    if ((src & smask) != (rule.src & smask)) return 0;
    if ((dst & dmask) != (rule.dst & dmask)) return 0;
    if ((key.proto & rule.proto_mask) != (rule.proto & rule.proto_mask)) return 0;
    if (key.sport < rule.sport_lo || key.sport > rule.sport_hi) return 0;
    if (key.dport < rule.dport_lo || key.dport > rule.dport_hi) return 0;
    if (rule.l4_required && !key.l4_valid) return 0;
    if ((key.dscp & rule.dscp_mask) != (rule.dscp & rule.dscp_mask)) return 0;
    if ((key.flags & rule.flags_mask) != (rule.flags & rule.flags_mask)) return 0;
    if ((key.port & rule.port_mask) != (rule.port & rule.port_mask)) return 0;
    return 1;
  endfunction

  // A key that a rule matches, other fields drawn at random
  function automatic lkp_key_t key_for_rule(lkp_rule_t rule);
    lkp_key_t key;
    bit [127:0] smask = prefix_mask(rule.family, rule.src_len);
    bit [127:0] dmask = prefix_mask(rule.family, rule.dst_len);
    key = '{default: '0};
    key.family = rule.family;
    key.vrf = 4'($urandom);
    key.src = (rule.src & smask) | (rand128() & ~smask);
    key.dst = (rule.dst & dmask) | (rand128() & ~dmask);
    if (!rule.family) begin
      key.src[127:32] = '0;
      key.dst[127:32] = '0;
    end
    key.proto = (rule.proto & rule.proto_mask) | (8'($urandom) & ~rule.proto_mask);
    key.sport = 16'(rand_range(int'(rule.sport_lo), int'(rule.sport_hi)));
    key.dport = 16'(rand_range(int'(rule.dport_lo), int'(rule.dport_hi)));
    key.l4_valid = rule.l4_required ? 1'b1 : 1'($urandom);
    key.dscp = (rule.dscp & rule.dscp_mask) | (6'($urandom) & ~rule.dscp_mask);
    key.flags = (rule.flags & rule.flags_mask) | (8'($urandom) & ~rule.flags_mask);
    key.port = (rule.port & rule.port_mask) | (5'($urandom) & ~rule.port_mask);
    return key;
  endfunction

  function automatic lkp_key_t random_key();
    lkp_key_t key;
    key.tag = '0;
    key.family = 1'($urandom);
    key.vrf = 4'($urandom);
    key.src = rand128();
    key.dst = rand128();
    key.proto = 8'($urandom);
    key.sport = 16'($urandom);
    key.dport = 16'($urandom);
    key.l4_valid = 1'($urandom);
    key.dscp = 6'($urandom);
    key.flags = 8'($urandom);
    key.port = 5'($urandom);
    return key;
  endfunction

  // ==========================================================================
  // Table operations
  // ==========================================================================
  function automatic lkp_op_t op_stage(bit [447:0] data);
    lkp_op_t op;
    op.kind = LKP_OP_STAGE;
    op.data = '0;
    op.cmd_op = '0;
    op.ram = '0;
    op.addr = '0;
    op.reg_offset = '0;
    op.reg_value = '0;
    op.visible = 0;
    op.data = data;
    return op;
  endfunction

  function automatic lkp_op_t op_cmd(bit [1:0] cmd_op, bit [4:0] ram, bit [15:0] addr,
                                     bit visible = 0);
    lkp_op_t op;
    op.kind = LKP_OP_CMD;
    op.data = '0;
    op.cmd_op = '0;
    op.ram = '0;
    op.addr = '0;
    op.reg_offset = '0;
    op.reg_value = '0;
    op.visible = 0;
    op.cmd_op = cmd_op;
    op.ram = ram;
    op.addr = addr;
    op.visible = visible;
    return op;
  endfunction

  function automatic lkp_op_t op_root(bit [11:0] offset, bit [31:0] value);
    lkp_op_t op;
    op.kind = LKP_OP_ROOT;
    op.data = '0;
    op.cmd_op = '0;
    op.ram = '0;
    op.addr = '0;
    op.reg_offset = '0;
    op.reg_value = '0;
    op.visible = 0;
    op.reg_offset = offset;
    op.reg_value = value;
    return op;
  endfunction

  function automatic void push_write(ref lkp_op_t ops[$], input int ram, input int unsigned addr,
                                     input bit [447:0] data);
    ops.push_back(op_stage(data));
    ops.push_back(op_cmd(`RP_LKP_OP_WRITE, 5'(ram), 16'(addr)));
  endfunction

  function automatic void push_commit(ref lkp_op_t ops[$], input bit visible = 1);
    ops.push_back(op_cmd(`RP_LKP_OP_COMMIT, 5'd0, 16'd0, visible));
  endfunction

  function automatic int unsigned route_root(bit family, bit [3:0] vrf);
    return (family ? VRFS : 0) + (vrf % VRFS);
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  virtual class rp_lkp_ref;
    pure virtual function lkp_result_t lookup(lkp_key_t key, int unsigned n);
  endclass

  // Routes by (family, VRF, length, prefix) and rules, each with the update
  // sequences over which it is seen
  class rp_lkp_tb_model extends rp_lkp_ref;
    localparam int unsigned NEVER = 32'hFFFF_FFFF;

    typedef struct {
      int unsigned from_n;
      int unsigned to_n;
      bit [15:0]   data;
    } route_version_t;

    typedef struct {
      int unsigned from_n;
      int unsigned to_n;
      lkp_rule_t   rule;
    } rule_version_t;

    typedef struct {
      int unsigned from_n;
      bit [15:0]   action;
    } default_version_t;

    route_version_t   routes[string]    [$];
    rule_version_t    rules         [$];
    default_version_t defaults      [2] [$];

    static function string route_key(bit family, bit [3:0] vrf, int len, bit [127:0] prefix);
      return
          $sformatf("%0d.%0d.%0d.%h", family, vrf % VRFS, len, prefix & prefix_mask(family, len));
    endfunction

    function void add_route(int unsigned n, lkp_route_t route);
      string key = route_key(route.family, route.vrf, route.len, route.prefix);
      route_version_t version;
      remove_route(n, route);
      version.from_n = n;
      version.to_n   = NEVER;
      version.data   = route.data;
      routes[key].push_back(version);
    endfunction

    function void remove_route(int unsigned n, lkp_route_t route);
      string key = route_key(route.family, route.vrf, route.len, route.prefix);
      if (!routes.exists(key)) return;
      foreach (routes[key][i]) if (routes[key][i].to_n == NEVER) routes[key][i].to_n = n;
    endfunction

    function void add_rule(int unsigned n, lkp_rule_t rule);
      rule_version_t version;
      remove_rule(n, rule.id);
      version.from_n = n;
      version.to_n   = NEVER;
      version.rule   = rule;
      rules.push_back(version);
    endfunction

    function void remove_rule(int unsigned n, bit [11:0] id);
      foreach (rules[i]) if (rules[i].rule.id == id && rules[i].to_n == NEVER) rules[i].to_n = n;
    endfunction

    function void set_default(int unsigned n, bit family, bit [15:0] action);
      default_version_t version;
      version.from_n = n;
      version.action = action;
      defaults[family].push_back(version);
    endfunction

    function bit [15:0] default_action(bit family, int unsigned n);
      bit [15:0] action = '0;
      foreach (defaults[family][i])
      if (defaults[family][i].from_n <= n) action = defaults[family][i].action;
      return action;
    endfunction

    virtual function lkp_result_t lookup(lkp_key_t key, int unsigned n);
      lkp_result_t result;
      bit [127:0] dst = key.family ? key.dst : {96'h0, key.dst[31:0]};
      int max_len = key.family ? 64 : 32;
      bit found = 0;
      result = '{default: '0};
      result.tag = key.tag;
      result.seq = n[7:0];

      // Longest prefix
      for (int len = max_len; len >= 0 && !found; len--) begin
        string name = route_key(key.family, key.vrf, len, dst);
        if (routes.exists(name)) begin
          foreach (routes[name][i]) begin
            if (routes[name][i].from_n <= n && n < routes[name][i].to_n) begin
              result.route_hit = 1'b1;
              result.route_len = 8'(len);
              result.route_data = routes[name][i].data;
              found = 1;
            end
          end
        end
      end

      // Best rule
      result.acl_action = default_action(key.family, n);
      foreach (rules[i]) begin
        if (rules[i].from_n <= n && n < rules[i].to_n && rule_matches(rules[i].rule, key)) begin
          if (!result.acl_hit || rules[i].rule.prio < prio_of(
                  result.acl_rule, n
              ) || (rules[i].rule.prio == prio_of(
                  result.acl_rule, n
              ) && rules[i].rule.id < result.acl_rule)) begin
            result.acl_hit    = 1'b1;
            result.acl_rule   = rules[i].rule.id;
            result.acl_action = rules[i].rule.action;
          end
        end
      end
      return result;
    endfunction

    function bit [15:0] prio_of(bit [11:0] id, int unsigned n);
      foreach (rules[i])
      if (rules[i].rule.id == id && rules[i].from_n <= n && n < rules[i].to_n)
        return rules[i].rule.prio;
      return '1;
    endfunction
  endclass

  // ==========================================================================
  // Changes told to the model when they become visible
  // ==========================================================================
  class rp_lkp_update;
    lkp_route_t         route_add     [$];
    lkp_route_t         route_remove  [$];
    lkp_rule_t          rule_add      [$];
    bit          [11:0] rule_remove   [$];
    bit                 set_default   [2];
    bit          [15:0] default_action[2];
    int unsigned        visible_n;

    function new();
      set_default = '{0, 0};
      visible_n   = 0;
    endfunction

    function void defaults(bit [15:0] ipv4, bit [15:0] ipv6);
      set_default = '{1, 1};
      default_action = '{ipv4, ipv6};
    endfunction

    virtual function void apply(int unsigned n);
    endfunction
  endclass

  class rp_lkp_tb_update extends rp_lkp_update;
    rp_lkp_tb_model model;

    function new(rp_lkp_tb_model model);
      super.new();
      this.model = model;
    endfunction

    virtual function void apply(int unsigned n);
      visible_n = n;
      foreach (route_remove[i]) model.remove_route(n, route_remove[i]);
      foreach (route_add[i]) model.add_route(n, route_add[i]);
      foreach (rule_remove[i]) model.remove_rule(n, rule_remove[i]);
      foreach (rule_add[i]) model.add_rule(n, rule_add[i]);
      for (int f = 0; f < 2; f++)
      if (set_default[f]) model.set_default(n, 1'(f), default_action[f]);
    endfunction
  endclass

  // Model in use by the scoreboard
  rp_lkp_ref reference;

  // Loaded routes and rules that the key driver aims at
  lkp_route_t aim_routes[$];
  lkp_rule_t aim_rules[$];

  // ==========================================================================
  // RAM chip enables
  // ==========================================================================
  // Units 0 to 2 are the route walk, the ACL walk and the rule compare.
  int ram_instances[3];
  longint unsigned ram_enables[3];
  longint unsigned ram_last[3];
  string ram_last_path;

  function automatic int ram_unit_of(string path);
    string unit_names[3] = '{"u_trie", "u_acl", "u_rule"};
    for (int u = 0; u < 3; u++) begin
      for (int i = 0; i + unit_names[u].len() <= path.len(); i++) begin
        if (path.substr(
                i, i + unit_names[u].len() - 1
            ) == unit_names[u] &&
                (i + unit_names[u].len() == path.len() || path[i+unit_names[u].len()] == "."))
          return u;
      end
    end
    return -1;
  endfunction

  function automatic void ram_enabled(int unit, string path);
    ram_enables[unit]++;
    ram_last[unit] = cycle;
    ram_last_path  = path;
  endfunction

  function automatic longint unsigned ram_last_any();
    longint unsigned last = 0;
    for (int u = 0; u < 3; u++) if (ram_enables[u] != 0 && ram_last[u] > last) last = ram_last[u];
    return last;
  endfunction

  function automatic int ram_width(int ram);
    if (ram < TRIE_LEVELS) return 222;
    if (ram == RAM_RESULT) return 16;
    if (ram >= RAM_ACL0) return 30;
    return 438;
  endfunction

  // ==========================================================================
  // Table image
  // ==========================================================================
  // Every word and root written through APB, with the update sequence from
  // which it is seen, walked by the word formats alone. On a mismatch the
  // walk tells whether the block or the table software is at fault.
  class rp_lkp_tb_image;
    typedef struct {
      int unsigned from_n;
      bit [447:0]  value;
    } version_t;

    typedef struct {
      int unsigned from_n;
      bit          bank;
      bit [31:0]   rt_node[2*VRFS];
      bit [31:0]   rt_def[2*VRFS];
      bit [31:0]   acl_node[2];
      bit [31:0]   acl_def[2];
    } roots_t;

    version_t            words[int]    [$];
    roots_t              snaps     [$];
    roots_t              standby;
    bit          [447:0] stage;
    int unsigned         commands;

    function new();
      stage = '0;
      restart();
    endfunction

    // RAMs keep their words through a reset, seen from sequence 0 on
    function void restart();
      roots_t zero;
      zero.from_n = 0;
      zero.bank   = 0;
      foreach (zero.rt_node[r]) zero.rt_node[r] = '0;
      foreach (zero.rt_def[r]) zero.rt_def[r] = '0;
      zero.acl_node = '{0, 0};
      zero.acl_def  = '{0, 0};
      snaps.delete();
      snaps.push_back(zero);
      standby  = zero;
      commands = 0;
      foreach (words[key]) begin
        version_t last = words[key][$];
        last.from_n = 0;
        words[key].delete();
        words[key].push_back(last);
      end
    endfunction

    function void write(bit [11:0] addr, bit [31:0] data, bit [3:0] strobe);
      bit [11:0] word = {addr[11:2], 2'b00};
      bit [31:0] mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
      if (word >= `RP_LKP_REG_STAGE && word < `RP_LKP_REG_STAGE + 12'd56) begin
        int w = (word - `RP_LKP_REG_STAGE) / 4;
        stage[32*w+:32] = (stage[32*w+:32] & ~mask) | (data & mask);
      end else if (word >= `RP_LKP_REG_RT_NODE && word < `RP_LKP_REG_RT_DEFAULT) begin
        int r = (word - `RP_LKP_REG_RT_NODE) / 4;
        if (r < 2 * VRFS)
          standby.rt_node[r] = ((standby.rt_node[r] & ~mask) | (data & mask)) & 32'h1_FFFF;
      end else if (word >= `RP_LKP_REG_RT_DEFAULT && word < `RP_LKP_REG_RT_DEFAULT + 12'h080) begin
        int r = (word - `RP_LKP_REG_RT_DEFAULT) / 4;
        if (r < 2 * VRFS)
          standby.rt_def[r] = ((standby.rt_def[r] & ~mask) | (data & mask)) & 32'h1_FFFF;
      end else if (word == `RP_LKP_REG_ACL_NODE || word == `RP_LKP_REG_ACL_NODE + 12'd4) begin
        int f = (word - `RP_LKP_REG_ACL_NODE) / 4;
        standby.acl_node[f] = ((standby.acl_node[f] & ~mask) | (data & mask)) & 32'h1_FFFF;
      end else if (word == `RP_LKP_REG_ACL_DEFAULT || word == `RP_LKP_REG_ACL_DEFAULT + 12'd4) begin
        int f = (word - `RP_LKP_REG_ACL_DEFAULT) / 4;
        standby.acl_def[f] = ((standby.acl_def[f] & ~mask) | (data & mask)) & 32'hFFFF;
      end else if (word == `RP_LKP_REG_CMD) begin
        command(data[25:24], int'(data[20:16]), int'(data[15:0]));
      end
    endfunction

    // Called for a CMD write that was queued
    function void command(bit [1:0] op, int ram, int unsigned addr);
      commands++;
      if (op == `RP_LKP_OP_WRITE) begin
        version_t version;
        bit [447:0] mask = '0;
        for (int b = 0; b < ram_width(ram); b++) mask[b] = 1'b1;
        version.from_n = commands;
        version.value  = stage & mask;
        words[ram*65536+int'(addr)].push_back(version);
      end else if (op == `RP_LKP_OP_COMMIT) begin
        roots_t next = standby;
        next.from_n = commands;
        next.bank   = !snaps[$].bank;
        snaps.push_back(next);
      end
    endfunction

    function bit [447:0] word_at(int ram, int unsigned addr, int unsigned n);
      bit [447:0] value = '0;
      int key = ram * 65536 + int'(addr);
      if (words.exists(key))
        foreach (words[key][i]) if (words[key][i].from_n <= n) value = words[key][i].value;
      return value;
    endfunction

    function roots_t roots_at(int unsigned n);
      roots_t roots = snaps[0];
      foreach (snaps[i]) if (snaps[i].from_n <= n) roots = snaps[i];
      return roots;
    endfunction

    // Walks of one key as the block would make them after n commands
    function lkp_result_t walk(lkp_key_t key, int unsigned n, output bit [21:0] error_info,
                               output bit error_side);
      lkp_result_t result;
      roots_t roots = roots_at(n);
      int unsigned root = route_root(key.family, key.vrf);
      bit [127:0] dst = key.family ? key.dst : {96'h0, key.dst[31:0]};
      bit [127:0] src = key.family ? key.src : {96'h0, key.src[31:0]};
      bit [65:0] walk_key = key.family ? dst[127:62] : {dst[31:0], 34'h0};
      bit route_error = 0, acl_error = 0;
      bit [21:0] route_info = '0, acl_info = '0;
      bit best_valid = 0;
      int unsigned best_addr = 0;
      int best_len = 0;
      bit [316:0] akey;
      int bucket = -1;
      bit [15:0] best_prio = '0;

      result = '{default: '0};
      result.tag = key.tag;
      result.seq = n[7:0];

      // Route walk
      if (roots.rt_node[root][16]) begin
        int unsigned addr = roots.rt_node[root][15:0];
        int last = key.family ? V6_LAST : V4_LAST;
        for (int k = 0; k <= last; k++) begin
          bit [447:0] node;
          bit [  5:0] c = walk_key[65-6*k-:6];
          bit [125:0] ibm;
          bit [ 63:0] ebm;
          if (addr >= trie_depth(k)) begin
            route_error = 1;
            route_info  = {2'd0, 4'(k), 16'(addr)};
            break;
          end
          node = word_at(k, addr, n);
          ibm  = node[`RP_LKP_TN_IBM_LSB+:126];
          ebm  = node[`RP_LKP_TN_EBM_LSB+:64];
          for (int l = 6; l >= 1; l--) begin
            int i = (1 << l) - 2 + (c >> (6 - l));
            if (ibm[i]) begin
              best_valid = 1;
              best_addr = node[`RP_LKP_TN_RBASE_LSB+:16] +
                  popcount(128'(ibm) & ((128'h1 << i) - 1));
              best_len = 6 * k + l;
              break;
            end
          end
          if (!ebm[c]) break;
          if (k == last) begin
            route_error = 1;
            route_info  = {2'd1, 4'(k), 16'(addr)};
            break;
          end
          addr = node[`RP_LKP_TN_CBASE_LSB+:16] + popcount(128'(ebm) & ((128'h1 << c) - 1));
        end
        if (!route_error && best_valid && best_addr >= result_depth) begin
          route_error = 1;
          route_info  = {2'd0, 4'hF, 16'(best_addr)};
        end
      end
      if (best_valid) begin
        result.route_hit  = 1;
        result.route_len  = 8'(best_len);
        result.route_data = word_at(RAM_RESULT, best_addr, n);
      end else if (roots.rt_def[root][16]) begin
        result.route_hit  = 1;
        result.route_data = roots.rt_def[root][15:0];
      end

      // ACL walk
      akey = {
        key.family,
        src,
        dst,
        key.proto,
        key.sport,
        key.dport,
        key.l4_valid,
        key.dscp,
        key.flags,
        key.port
      };
      result.acl_action = roots.acl_def[key.family][15:0];
      if (roots.acl_node[key.family][16]) begin
        int unsigned addr = roots.acl_node[key.family][15:0];
        for (int k = 0; k < ACL_LEVELS; k++) begin
          bit [447:0] node;
          bit [1:0] kind;
          int width;
          if (addr >= acl_depth(k)) begin
            acl_error = 1;
            acl_info  = {2'd0, 4'(k), 16'(addr)};
            break;
          end
          node  = word_at(RAM_ACL0 + k, addr, n);
          kind  = node[`RP_LKP_AN_KIND_LSB+:2];
          width = node[`RP_LKP_AN_WIDTH_LSB+:3];
          if (kind == `RP_LKP_KIND_EMPTY) break;
          if (kind == `RP_LKP_KIND_BUCKET) begin
            bucket = node[`RP_LKP_AN_ADDR_LSB+:16];
            break;
          end
          if (kind == 2'd3 || k == ACL_LEVELS - 1 || width == 0 || width == 7) begin
            acl_error = 1;
            acl_info  = {2'd2, 4'(k), 16'(addr)};
            break;
          end
          addr = node[`RP_LKP_AN_ADDR_LSB+:16] +
              int'((akey >> node[`RP_LKP_AN_OFFSET_LSB+:9]) & ((317'h1 << width) - 1));
        end
        if (!acl_error && bucket >= int'(buckets)) begin
          acl_error = 1;
          acl_info  = {2'd0, 4'hF, 16'(bucket)};
        end
      end
      if (!acl_error && bucket >= 0) begin
        for (int slot = 0; slot < 4; slot++) begin
          bit [447:0] word = word_at(RAM_SLOT0 + slot, bucket, n);
          lkp_rule_t rule = slot_rule(word);
          if (!word[roots.bank]) continue;
          if (!rule_matches(rule, key)) continue;
          if (!result.acl_hit || rule.prio < best_prio ||
              (rule.prio == best_prio && rule.id < result.acl_rule)) begin
            result.acl_hit    = 1;
            result.acl_rule   = rule.id;
            result.acl_action = rule.action;
            best_prio         = rule.prio;
          end
        end
      end

      // Errors
      error_info = route_error ? route_info : acl_info;
      error_side = !route_error;
      if (route_error || acl_error) begin
        result.route_hit  = 0;
        result.route_len  = 0;
        result.route_data = 0;
        result.acl_hit    = 0;
        result.acl_rule   = 0;
        result.acl_action = roots.acl_def[key.family][15:0];
        result.error      = 1;
      end
      return result;
    endfunction
  endclass

  function automatic lkp_rule_t slot_rule(bit [447:0] word);
    lkp_rule_t rule;
    rule.family      = word[`RP_LKP_SL_FAMILY_LSB];
    rule.l4_required = word[`RP_LKP_SL_L4REQ_LSB];
    rule.src_len     = word[`RP_LKP_SL_SLEN_LSB+:8];
    rule.dst_len     = word[`RP_LKP_SL_DLEN_LSB+:8];
    rule.src         = word[`RP_LKP_SL_SRC_LSB+:128];
    rule.dst         = word[`RP_LKP_SL_DST_LSB+:128];
    rule.proto       = word[`RP_LKP_SL_PROTO_LSB+:8];
    rule.proto_mask  = word[`RP_LKP_SL_PMASK_LSB+:8];
    rule.sport_lo    = word[`RP_LKP_SL_SPLO_LSB+:16];
    rule.sport_hi    = word[`RP_LKP_SL_SPHI_LSB+:16];
    rule.dport_lo    = word[`RP_LKP_SL_DPLO_LSB+:16];
    rule.dport_hi    = word[`RP_LKP_SL_DPHI_LSB+:16];
    rule.dscp        = word[`RP_LKP_SL_DSCP_LSB+:6];
    rule.dscp_mask   = word[`RP_LKP_SL_DMASK_LSB+:6];
    rule.flags       = word[`RP_LKP_SL_FLAGS_LSB+:8];
    rule.flags_mask  = word[`RP_LKP_SL_FMASK_LSB+:8];
    rule.port        = word[`RP_LKP_SL_PORT_LSB+:5];
    rule.port_mask   = word[`RP_LKP_SL_PTMASK_LSB+:5];
    rule.prio        = word[`RP_LKP_SL_PRIO_LSB+:16];
    rule.id          = word[`RP_LKP_SL_RULE_LSB+:12];
    rule.action      = word[`RP_LKP_SL_ACTION_LSB+:16];
    return rule;
  endfunction

  rp_lkp_tb_image image;

  // ==========================================================================
  // Small table builder
  // ==========================================================================
  // Each call builds a whole table into fresh words, so a change is made
  // by a rebuild and a COMMIT of the new root.
  class rp_lkp_tb_builder;
    int unsigned next_free[32];

    function new();
      foreach (next_free[i]) next_free[i] = 0;
    endfunction

    function int unsigned alloc(int ram, int unsigned count);
      int unsigned base;
      if (next_free[ram] + count > ram_depth(ram)) begin
        next_free[ram] = 0;
        if (count > ram_depth(ram))
          tb_error($sformatf("builder: %0d words do not fit RAM %0d", count, ram));
      end
      base = next_free[ram];
      next_free[ram] += count;
      return base;
    endfunction

    // ------------------------------------------------------------------------
    // Trie of one root
    // ------------------------------------------------------------------------
    static function bit [65:0] walk_bits(bit family, bit [127:0] addr);
      return family ? addr[127:62] : {addr[31:0], 34'h0};
    endfunction

    static function string node_name(int level, bit [65:0] path);
      return $sformatf("%0d.%h", level, path);
    endfunction

    function void build_trie(bit family, bit [3:0] vrf, lkp_route_t routes[$], ref lkp_op_t ops[$]);
      bit [125:0] ibm   [string];
      bit [ 63:0] ebm   [string];
      bit [ 15:0] data  [string];
      bit [ 65:0] level_paths[TRIE_LEVELS][$];
      bit [ 15:0] addr_of [string];
      bit def_valid = 0;
      bit [15:0] def_data = '0;
      int unsigned root = route_root(family, vrf);
      bit [ 65:0] ones = '1;

      // Bitmaps
      foreach (routes[r]) begin
        bit [65:0] walk;
        int k, l;
        if (routes[r].family != family || (routes[r].vrf % VRFS) != (vrf % VRFS)) continue;
        if (routes[r].len == 0) begin
          def_valid = 1;
          def_data  = routes[r].data;
          continue;
        end
        walk = walk_bits(family, routes[r].prefix) & (ones << (66 - routes[r].len));
        k = (routes[r].len - 1) / 6;
        l = routes[r].len - 6 * k;
        for (int j = 0; j <= k; j++) begin
          bit [65:0] path = (j == 0) ? 66'h0 : walk & (ones << (66 - 6 * j));
          string name = node_name(j, path);
          bit [5:0] c = walk[65-6*j-:6];
          if (!ibm.exists(name)) begin
            ibm[name] = '0;
            ebm[name] = '0;
          end
          if (j < k) ebm[name][c] = 1'b1;
          else begin
            int i = (1 << l) - 2 + (c >> (6 - l));
            ibm[name][i] = 1'b1;
            data[$sformatf("%s.%0d", name, i)] = routes[r].data;
          end
        end
      end

      // Addresses, level by level in child order
      if (ibm.exists(node_name(0, 66'h0))) begin
        level_paths[0].push_back('0);
        addr_of[node_name(0, 66'h0)] = 16'(alloc(0, 1));
      end
      for (int k = 0; k < TRIE_LEVELS; k++) begin
        foreach (level_paths[k][p]) begin
          bit [65:0] path = level_paths[k][p];
          string name = node_name(k, path);
          int unsigned cbase = 0, rbase = 0, rank = 0;
          if (ebm[name] != 0) begin
            cbase = alloc(k + 1, popcount(128'(ebm[name])));
            for (int c = 0; c < 64; c++) begin
              if (ebm[name][c]) begin
                bit [65:0] child = path | (66'(c) << (60 - 6 * k));
                level_paths[k+1].push_back(child);
                addr_of[node_name(k+1, child)] = 16'(cbase + rank);
                rank++;
              end
            end
          end
          if (ibm[name] != 0) begin
            rbase = alloc(RAM_RESULT, popcount(128'(ibm[name])));
            rank  = 0;
            for (int i = 0; i < 126; i++) begin
              if (ibm[name][i]) begin
                push_write(ops, RAM_RESULT, rbase + rank, 448'(data[$sformatf("%s.%0d", name, i)]));
                rank++;
              end
            end
          end
          push_write(ops, k, addr_of[name], trie_node_word(
                     16'(rbase), 16'(cbase), ibm[name], ebm[name]));
        end
      end

      // Standby root
      ops.push_back(op_root(
                    12'(`RP_LKP_REG_RT_NODE + 4 * root),
                    level_paths[0].size() ? {15'h0, 1'b1, addr_of[node_name(
                        0, 66'h0)]} : 32'h0
                    ));
      ops.push_back(op_root(12'(`RP_LKP_REG_RT_DEFAULT + 4 * root), {15'h0, def_valid, def_data}));
    endfunction

    // ------------------------------------------------------------------------
    // Decision tree of one family
    // ------------------------------------------------------------------------
    function bit choose_cut(lkp_rule_t rules[$], int level, output int offset, output int width);
      bit [316:0] care[$];
      bit [316:0] value[$];
      int best_max = rules.size();
      int best_sum = 0;
      bit found = 0;
      offset = 0;
      width  = 6;
      foreach (rules[r]) begin
        bit [316:0] c, v;
        rule_bits(rules[r], c, v);
        care.push_back(c);
        value.push_back(v);
      end
      for (int o = 0; o + 6 <= 317; o++) begin
        int most = 0, sum = 0;
        for (int v = 0; v < 64; v++) begin
          int count = 0;
          foreach (rules[r])
          if ((((care[r] >> o) & 317'h3F) & ((value[r] >> o) ^ 317'(v))) == 0) count++;
          sum += count;
          if (count > most) most = count;
        end
        if (most < best_max || (most == best_max && found && sum < best_sum)) begin
          best_max = most;
          best_sum = sum;
          offset = o;
          found = 1;
        end
      end
      return found;
    endfunction

    function void fill_acl(int level, int unsigned addr, lkp_rule_t rules[$], bit [1:0] live,
                           ref lkp_op_t ops[$]);
      int offset, width;
      if (rules.size() == 0) begin
        push_write(ops, RAM_ACL0 + level, addr, acl_node_word(`RP_LKP_KIND_EMPTY, 0, 0, 0));
      end else if (rules.size() <= 4) begin
        int unsigned bucket = alloc(RAM_SLOT0, 1);
        for (int s = 0; s < 4; s++)
        push_write(ops, RAM_SLOT0 + s, bucket, s < rules.size() ? slot_word(rules[s], live) : '0);
        push_write(ops, RAM_ACL0 + level, addr, acl_node_word(`RP_LKP_KIND_BUCKET, 16'(bucket), 0, 0
                   ));
      end else if (level == ACL_LEVELS - 1 || !choose_cut(rules, level, offset, width)) begin
        tb_error($sformatf(
                 "builder: %0d rules cannot be split at ACL level %0d", rules.size(), level));
      end else begin
        int unsigned base = alloc(RAM_ACL0 + level + 1, 1 << width);
        for (int v = 0; v < (1 << width); v++) begin
          lkp_rule_t subset[$];
          foreach (rules[r]) begin
            bit [316:0] care, value;
            rule_bits(rules[r], care, value);
            if ((((care >> offset) & 317'h3F) & ((value >> offset) ^ 317'(v))) == 0)
              subset.push_back(rules[r]);
          end
          fill_acl(level + 1, base + v, subset, live, ops);
        end
        push_write(ops, RAM_ACL0 + level, addr, acl_node_word(
                   `RP_LKP_KIND_CUT, 16'(base), 9'(offset), 3'(width)));
      end
    endfunction

    function void build_acl(bit family, lkp_rule_t rules[$], bit [15:0] default_action,
                            ref lkp_op_t ops[$], input bit [1:0] live = 2'b11);
      lkp_rule_t own[$];
      foreach (rules[r]) if (rules[r].family == family) own.push_back(rules[r]);
      if (own.size() == 0) begin
        ops.push_back(op_root(12'(`RP_LKP_REG_ACL_NODE + 4 * family), 32'h0));
      end else begin
        int unsigned root = alloc(RAM_ACL0, 1);
        fill_acl(0, root, own, live, ops);
        ops.push_back(op_root(12'(`RP_LKP_REG_ACL_NODE + 4 * family), {15'h0, 1'b1, 16'(root)}));
      end
      ops.push_back(op_root(12'(`RP_LKP_REG_ACL_DEFAULT + 4 * family), {16'h0, default_action}));
    endfunction
  endclass

endpackage
