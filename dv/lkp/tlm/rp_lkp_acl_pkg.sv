// ============================================================================
// rp_lkp_acl_pkg.sv : ACL model, decision-tree manager and rule generator
// ============================================================================

package rp_lkp_acl_pkg;

  import rp_lkp_types_pkg::*;

  // ==========================================================================
  // Formats
  // ==========================================================================
  localparam int AKEY_W = 317;
  localparam int SLOTS = 4;
  localparam int CUT_MAX = 6;

  // ACL key fields, LSB first
  localparam int AK_PORT = 0;
  localparam int AK_FLAGS = 5;
  localparam int AK_DSCP = 13;
  localparam int AK_L4V = 19;
  localparam int AK_DPORT = 20;
  localparam int AK_SPORT = 36;
  localparam int AK_PROTO = 52;
  localparam int AK_DST = 60;
  localparam int AK_SRC = 188;
  localparam int AK_FAMILY = 316;

  // RAM numbers
  localparam int RAM_SLOT0 = 20;
  localparam int RAM_ACL0 = 24;

  // Node kinds
  localparam int KIND_EMPTY = 0;
  localparam int KIND_BUCKET = 1;
  localparam int KIND_CUT = 2;

  // Register offsets
  localparam bit [11:0] REG_ACL_NODE = 12'h200;
  localparam bit [11:0] REG_ACL_DEFAULT = 12'h208;

  typedef bit [AKEY_W-1:0] acl_key_t;

  // ==========================================================================
  // Key and slot encoding
  // ==========================================================================
  function automatic acl_key_t acl_key(lkp_key_t key);
    acl_key_t bits = '0;
    bit [127:0] src = key.src;
    bit [127:0] dst = key.dst;

    if (!key.family) begin
      src[127:32] = '0;
      dst[127:32] = '0;
    end
    bits[AK_PORT+:5]   = key.port;
    bits[AK_FLAGS+:8]  = key.flags;
    bits[AK_DSCP+:6]   = key.dscp;
    bits[AK_L4V]       = key.l4_valid;
    bits[AK_DPORT+:16] = key.dport;
    bits[AK_SPORT+:16] = key.sport;
    bits[AK_PROTO+:8]  = key.proto;
    bits[AK_DST+:128]  = dst;
    bits[AK_SRC+:128]  = src;
    bits[AK_FAMILY]    = key.family;
    return bits;
  endfunction

  function automatic bit [447:0] slot_word(lkp_rule_t rule, bit [1:0] live);
    bit [447:0] word = '0;
    bit [  7:0] src_len = rule.src_len[7:0];
    bit [  7:0] dst_len = rule.dst_len[7:0];

    word[1:0]     = live;
    word[2]       = rule.family;
    word[3]       = rule.l4_required;
    word[11:4]    = src_len;
    word[19:12]   = dst_len;
    word[147:20]  = rule.src;
    word[275:148] = rule.dst;
    word[283:276] = rule.proto;
    word[291:284] = rule.proto_mask;
    word[307:292] = rule.sport_lo;
    word[323:308] = rule.sport_hi;
    word[339:324] = rule.dport_lo;
    word[355:340] = rule.dport_hi;
    word[361:356] = rule.dscp;
    word[367:362] = rule.dscp_mask;
    word[375:368] = rule.flags;
    word[383:376] = rule.flags_mask;
    word[388:384] = rule.port;
    word[393:389] = rule.port_mask;
    word[409:394] = rule.prio;
    word[421:410] = rule.id;
    word[437:422] = rule.action;
    return word;
  endfunction

  function automatic bit [447:0] node_word(int kind, int addr, int offset, int width);
    bit [447:0] word = '0;

    word[1:0]   = kind[1:0];
    word[17:2]  = addr[15:0];
    word[26:18] = offset[8:0];
    word[29:27] = width[2:0];
    return word;
  endfunction

  // Rule precedence: lower priority value, then lower rule ID
  function automatic bit rule_before(lkp_rule_t first, lkp_rule_t second);
    if (first.prio != second.prio) return first.prio < second.prio;
    return first.id < second.id;
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  class rp_lkp_acl_model;

    typedef struct {
      int unsigned start;
      int unsigned stop;
      lkp_rule_t   rule;
    } version_t;

    typedef struct {
      int unsigned start;
      bit [15:0]   action;
    } default_t;

    version_t versions     [2][$];
    default_t defaults     [2][$];
    int       current[int];

    function new();
    endfunction

    function void add(int unsigned n, lkp_rule_t rule);
      version_t version;

      remove(n, rule.id);
      version.start = n;
      version.stop  = 32'hFFFF_FFFF;
      version.rule  = rule;
      versions[rule.family].push_back(version);
      current[rule.id] = {rule.family, 30'(versions[rule.family].size() - 1)};
    endfunction

    function void remove(int unsigned n, bit [11:0] id);
      int handle;

      if (!current.exists(id)) return;
      handle = current[id];
      versions[handle[30]][handle[29:0]].stop = n;
      current.delete(id);
    endfunction

    function void set_default(int unsigned n, bit family, bit [15:0] action);
      default_t entry;

      entry.start  = n;
      entry.action = action;
      defaults[family].push_back(entry);
    endfunction

    function bit [15:0] default_action(bit family, int unsigned n);
      bit          [15:0] action = '0;
      int unsigned        start = 0;

      for (int i = 0; i < defaults[family].size(); i++) begin
        if (defaults[family][i].start <= n && defaults[family][i].start >= start) begin
          start  = defaults[family][i].start;
          action = defaults[family][i].action;
        end
      end
      return action;
    endfunction

    static function bit prefix_match(bit [127:0] address, bit [127:0] prefix, int length,
                                     bit family);
      int         width = family ? 128 : 32;
      bit [127:0] mask;

      if (length > width) length = width;
      if (length <= 0) return 1;
      mask = ~128'h0 << (width - length);
      if (!family) mask[127:32] = '0;
      return ((address ^ prefix) & mask) == '0;
    endfunction

    static function bit rule_matches(lkp_rule_t rule, lkp_key_t key);
      if (rule.family != key.family) return 0;
      if (!prefix_match(key.src, rule.src, rule.src_len, key.family)) return 0;
      if (!prefix_match(key.dst, rule.dst, rule.dst_len, key.family)) return 0;
      if (((key.proto ^ rule.proto) & rule.proto_mask) != 0) return 0;
      if (key.sport < rule.sport_lo || key.sport > rule.sport_hi) return 0;
      if (key.dport < rule.dport_lo || key.dport > rule.dport_hi) return 0;
      if (rule.l4_required && !key.l4_valid) return 0;
      if (((key.dscp ^ rule.dscp) & rule.dscp_mask) != 0) return 0;
      if (((key.flags ^ rule.flags) & rule.flags_mask) != 0) return 0;
      if (((key.port ^ rule.port) & rule.port_mask) != 0) return 0;
      return 1;
    endfunction

    function void lookup(lkp_key_t key, int unsigned n, output bit hit, output bit [11:0] rule,
                         output bit [15:0] action);
      lkp_rule_t best;

      hit = 0;
      for (int i = 0; i < versions[key.family].size(); i++) begin
        if (versions[key.family][i].start > n || versions[key.family][i].stop <= n) continue;
        if (hit && !rule_before(versions[key.family][i].rule, best)) continue;
        if (!rule_matches(versions[key.family][i].rule, key)) continue;
        hit  = 1;
        best = versions[key.family][i].rule;
      end
      rule   = hit ? best.id : 12'd0;
      action = hit ? best.action : default_action(key.family, n);
    endfunction

    // Rules live at full sequence n, in no particular order
    function void rules_at(int unsigned n, ref lkp_rule_t rules[$]);
      rules.delete();
      for (int family = 0; family < 2; family++) begin
        for (int i = 0; i < versions[family].size(); i++) begin
          if (versions[family][i].start <= n && versions[family][i].stop > n)
            rules.push_back(versions[family][i].rule);
        end
      end
    endfunction

  endclass

  // ==========================================================================
  // Tree building blocks
  // ==========================================================================

  // Lowest value at or above low that fits the pattern, compared with high
  function automatic bit range_meets(bit [15:0] care, bit [15:0] value, bit [15:0] low,
                                     bit [15:0] high);
    bit [15:0] above;
    bit [15:0] below;
    bit [15:0] candidate;

    if (low > high) return 0;
    value &= care;
    if (((low ^ value) & care) == 0) return 1;
    for (int b = 0; b < 16; b++) begin
      if (low[b] || (care[b] && !value[b])) continue;
      above = (b == 15) ? 16'h0 : (16'hFFFF << (b + 1));
      if (((low ^ value) & care & above) != 0) continue;
      below = (16'h1 << b) - 16'h1;
      candidate = (low & above) | (16'h1 << b) | (value & below);
      return candidate <= high;
    end
    return 0;
  endfunction

  function automatic bit range_holds(bit [15:0] care, bit [15:0] value, bit [15:0] low,
                                     bit [15:0] high);
    return (value & care) >= low && (value | ~care) <= high;
  endfunction

  class rp_lkp_acl_entry;
    lkp_rule_t           rule;
    int                  serial;
    int unsigned         rank;
    acl_key_t            care;
    acl_key_t            value;
    acl_key_t            hint_care;
    bit                  ranged;
    bit          [447:0] slot;

    function new(lkp_rule_t rule, int serial);
      this.rule        = rule;
      this.serial      = serial;
      rank             = {4'h0, rule.prio, rule.id};
      slot             = slot_word(rule, 2'b00);
      care             = '0;
      value            = '0;

      care[AK_FAMILY]  = 1;
      value[AK_FAMILY] = rule.family;
      add_prefix(AK_SRC, rule.src, rule.src_len);
      add_prefix(AK_DST, rule.dst, rule.dst_len);
      care[AK_PROTO+:8] = rule.proto_mask;
      value[AK_PROTO+:8] = rule.proto & rule.proto_mask;
      care[AK_DSCP+:6] = rule.dscp_mask;
      value[AK_DSCP+:6] = rule.dscp & rule.dscp_mask;
      care[AK_FLAGS+:8] = rule.flags_mask;
      value[AK_FLAGS+:8] = rule.flags & rule.flags_mask;
      care[AK_PORT+:5] = rule.port_mask;
      value[AK_PORT+:5] = rule.port & rule.port_mask;
      care[AK_L4V] = rule.l4_required;
      value[AK_L4V] = rule.l4_required;
      ranged              = !(rule.sport_lo == 0 && rule.sport_hi == 16'hFFFF &&
                              rule.dport_lo == 0 && rule.dport_hi == 16'hFFFF);

      // Port ranges stay out of the cube. The hint only steers cut choice.
      hint_care = care;
      hint_care[AK_SPORT+:16] = range_hint(rule.sport_lo, rule.sport_hi);
      hint_care[AK_DPORT+:16] = range_hint(rule.dport_lo, rule.dport_hi);
      value[AK_SPORT+:16] = rule.sport_lo & hint_care[AK_SPORT+:16];
      value[AK_DPORT+:16] = rule.dport_lo & hint_care[AK_DPORT+:16];
    endfunction

    static function bit [15:0] range_hint(bit [15:0] low, bit [15:0] high);
      bit [15:0] differ = low ^ high;
      bit [15:0] mask = 16'hFFFF;

      for (int b = 15; b >= 0; b--) begin
        if (differ[b]) begin
          mask = (b == 15) ? 16'h0 : (16'hFFFF << (b + 1));
          break;
        end
      end
      if (low == 0 && high == 16'hFFFF) mask = 0;
      return mask;
    endfunction

    function void add_prefix(int lsb, bit [127:0] prefix, int length);
      int width = rule.family ? 128 : 32;

      if (length > width) length = width;
      if (!rule.family) care[lsb+32+:96] = '1;
      for (int b = 0; b < length; b++) begin
        care[lsb+width-1-b]  = 1;
        value[lsb+width-1-b] = prefix[width-1-b];
      end
    endfunction

    // Some key in the region matches the rule
    function bit overlaps(acl_key_t region_care, acl_key_t region_value);
      acl_key_t both = care & region_care;

      if (((value ^ region_value) & both & ~port_bits()) != '0) return 0;
      if (!ranged) return 1;
      if (!range_meets(
              region_care[AK_SPORT+:16], region_value[AK_SPORT+:16], rule.sport_lo, rule.sport_hi
          ))
        return 0;
      return range_meets(
          region_care[AK_DPORT+:16], region_value[AK_DPORT+:16], rule.dport_lo, rule.dport_hi
      );
    endfunction

    // Every key in the region matches the rule
    function bit covers(acl_key_t region_care, acl_key_t region_value);
      acl_key_t cube = care & ~port_bits();

      if ((cube & ~region_care) != '0) return 0;
      if (((value ^ region_value) & cube) != '0) return 0;
      if (!ranged) return 1;
      if (!range_holds(
              region_care[AK_SPORT+:16], region_value[AK_SPORT+:16], rule.sport_lo, rule.sport_hi
          ))
        return 0;
      return range_holds(
          region_care[AK_DPORT+:16], region_value[AK_DPORT+:16], rule.dport_lo, rule.dport_hi
      );
    endfunction

    // Every key of the region that matches the other rule matches this one
    // too. The port test asks for the whole span that the other rule can
    // take in the region, which is enough, though not always needed.
    function bit shadows(rp_lkp_acl_entry other, acl_key_t region_care, acl_key_t region_value);
      acl_key_t cube = care & ~port_bits();
      acl_key_t both_care = (other.care | region_care) & ~port_bits();
      acl_key_t both_value = (other.value & other.care) | (region_value & region_care);

      if ((cube & ~both_care) != '0) return 0;
      if (((value ^ both_value) & cube) != '0) return 0;
      if (!ranged) return 1;
      if (!span_inside(
              region_care[AK_SPORT+:16],
              region_value[AK_SPORT+:16],
              other.rule.sport_lo,
              other.rule.sport_hi,
              rule.sport_lo,
              rule.sport_hi
          ))
        return 0;
      return span_inside(
          region_care[AK_DPORT+:16],
          region_value[AK_DPORT+:16],
          other.rule.dport_lo,
          other.rule.dport_hi,
          rule.dport_lo,
          rule.dport_hi
      );
    endfunction

    static function bit span_inside(bit [15:0] region_care, bit [15:0] region_value, bit [15:0] low,
                                    bit [15:0] high, bit [15:0] outer_low, bit [15:0] outer_high);
      bit [15:0] region_low = region_value & region_care;
      bit [15:0] region_high = region_value | ~region_care;

      if (region_low > low) low = region_low;
      if (region_high < high) high = region_high;
      return low > high || (outer_low <= low && high <= outer_high);
    endfunction

    static function acl_key_t port_bits();
      acl_key_t bits = '0;

      bits[AK_SPORT+:16] = '1;
      bits[AK_DPORT+:16] = '1;
      return bits;
    endfunction

  endclass

  typedef class rp_lkp_acl_bucket;

  class rp_lkp_acl_node;
    int               serial;
    int               level;
    int               addr;
    acl_key_t         care;
    acl_key_t         value;
    bit               cut;
    int               offset;
    int               width;
    int               base;
    bit               fresh;
    bit               dirty;
    rp_lkp_acl_node   parent;
    rp_lkp_acl_node   children[$];
    rp_lkp_acl_bucket bucket;
    rp_lkp_acl_entry  full    [$];
    rp_lkp_acl_entry  content [$];

    function bit [447:0] word();
      if (cut) return node_word(KIND_CUT, base, offset, width);
      if (bucket != null) return node_word(KIND_BUCKET, bucket.addr, 0, 0);
      return node_word(KIND_EMPTY, 0, 0, 0);
    endfunction
  endclass

  // A bucket may serve several leaves. It holds the union of their
  // contents, and a rule that misses a leaf's region never matches there.
  class rp_lkp_acl_bucket;
    int              addr;
    rp_lkp_acl_entry slot [SLOTS];
    rp_lkp_acl_node  users[    $];

    function bit holds(rp_lkp_acl_entry entry);
      for (int s = 0; s < SLOTS; s++) if (slot[s] == entry) return 1;
      return 0;
    endfunction

    function int held();
      int count = 0;

      for (int s = 0; s < SLOTS; s++) count += (slot[s] != null);
      return count;
    endfunction

    function void drop_user(rp_lkp_acl_node leaf);
      foreach (users[i]) begin
        if (users[i] == leaf) begin
          users.delete(i);
          return;
        end
      end
    endfunction
  endclass

  // Words of one RAM, handed out first fit from a list of free runs
  class rp_lkp_acl_words;
    int size;
    int used;
    int peak;
    int run_start [$];
    int run_length[$];

    function new(int size);
      this.size = size;
      if (size > 0) begin
        run_start.push_back(0);
        run_length.push_back(size);
      end
    endfunction

    function int take(int count);
      int start;

      foreach (run_start[i]) begin
        if (run_length[i] < count) continue;
        start = run_start[i];
        run_start[i] += count;
        run_length[i] -= count;
        if (run_length[i] == 0) begin
          run_start.delete(i);
          run_length.delete(i);
        end
        used += count;
        if (used > peak) peak = used;
        return start;
      end
      return -1;
    endfunction

    function void give(int start, int count);
      int place = run_start.size();

      foreach (run_start[i]) begin
        if (run_start[i] > start) begin
          place = i;
          break;
        end
      end
      run_start.insert(place, start);
      run_length.insert(place, count);
      used -= count;

      // Merge with neighbours
      if (place + 1 < run_start.size() && start + count == run_start[place+1]) begin
        run_length[place] += run_length[place+1];
        run_start.delete(place + 1);
        run_length.delete(place + 1);
      end
      if (place > 0 && run_start[place-1] + run_length[place-1] == start) begin
        run_length[place-1] += run_length[place];
        run_start.delete(place);
        run_length.delete(place);
      end
    endfunction
  endclass

  // ==========================================================================
  // Decision-tree table manager
  // ==========================================================================
  class rp_lkp_acl_manager;

    lkp_build_t       build;
    int               levels;
    bit               active;
    bit               failed;
    bit               refused;
    bit               trying;
    string            failure;
    real              cost_power;
    real              word_cost;
    int               window_tops;
    real              bits_per_level;
    rp_lkp_acl_node   root           [ 2];
    rp_lkp_acl_entry  live[int];
    rp_lkp_acl_words  node_ram       [];
    rp_lkp_acl_words  bucket_ram;
    int               serials;

    // State of the change being built
    rp_lkp_acl_node   unplaced       [ $];
    int               staged_slot    [ $];
    int               staged_addr    [ $];
    rp_lkp_acl_entry  staged_entry   [ $];
    int               freed_level    [ $];
    int               freed_start    [ $];
    int               freed_count    [ $];
    rp_lkp_acl_bucket freed_buckets  [ $];

    function new(lkp_build_t build);
      this.build     = build;
      levels         = build.acl_levels;
      cost_power     = 1.25;
      word_cost      = 0.01;
      window_tops    = 6;
      bits_per_level = 2.5;
      node_ram       = new[levels];
      for (int k = 0; k < levels; k++) node_ram[k] = new(build.acl_depth[k]);
      bucket_ram = new(build.buckets);
    endfunction

    // Every COMMIT flips the banks, so one played from another source must
    // be reported here before this manager's next change.
    function void note_commit();
      active = !active;
    endfunction

    function void set_active(bit bank);
      active = bank;
    endfunction

    function void usage(output int unsigned words[32]);
      foreach (words[i]) words[i] = 0;
      for (int k = 0; k < levels; k++) words[RAM_ACL0+k] = node_ram[k].peak;
      for (int s = 0; s < SLOTS; s++) words[RAM_SLOT0+s] = bucket_ram.peak;
    endfunction

    function void usage_now(output int unsigned words[32]);
      foreach (words[i]) words[i] = 0;
      for (int k = 0; k < levels; k++) words[RAM_ACL0+k] = node_ram[k].used;
      for (int s = 0; s < SLOTS; s++) words[RAM_SLOT0+s] = bucket_ram.used;
    endfunction

    function void fail(string reason);
      if (!failed) failure = reason;
      failed = 1;
      if (!trying) $error("ACL manager: %s", reason);
    endfunction

    // ------------------------------------------------------------------------
    // Ops
    // ------------------------------------------------------------------------
    static function lkp_op_t blank_op(lkp_op_kind_t kind);
      lkp_op_t op;

      op.kind       = kind;
      op.data       = '0;
      op.cmd_op     = 2'd0;
      op.ram        = '0;
      op.addr       = '0;
      op.reg_offset = '0;
      op.reg_value  = '0;
      op.visible    = 0;
      return op;
    endfunction

    static function void write(int ram, int addr, bit [447:0] data, ref lkp_op_t ops[$]);
      lkp_op_t op = blank_op(LKP_OP_STAGE);

      op.data = data;
      ops.push_back(op);
      op      = blank_op(LKP_OP_CMD);
      op.ram  = ram[4:0];
      op.addr = addr[15:0];
      ops.push_back(op);
    endfunction

    static function void commit(ref lkp_op_t ops[$]);
      lkp_op_t op = blank_op(LKP_OP_CMD);

      op.cmd_op  = 2'd2;
      op.visible = 1;
      ops.push_back(op);
    endfunction

    static function void root_write(bit [11:0] offset, bit [31:0] value, ref lkp_op_t ops[$]);
      lkp_op_t op = blank_op(LKP_OP_ROOT);

      op.reg_offset = offset;
      op.reg_value  = value;
      ops.push_back(op);
    endfunction

    // ------------------------------------------------------------------------
    // Lists
    // ------------------------------------------------------------------------
    static function void insert_sorted(ref rp_lkp_acl_entry list[$], input rp_lkp_acl_entry entry);
      int low = 0;
      int high = list.size();

      while (low < high) begin
        int middle = (low + high) / 2;
        if (list[middle].rank < entry.rank) low = middle + 1;
        else high = middle;
      end
      list.insert(low, entry);
    endfunction

    // Bucket contents of a region in priority order. A rule is left out
    // where one kept before it matches every key of the region that it
    // matches, and a rule that covers the whole region ends the list.
    static function void contents(input rp_lkp_acl_entry full[$], input acl_key_t care,
                                  input acl_key_t value, input int limit,
                                  ref rp_lkp_acl_entry result[$]);
      result.delete();
      foreach (full[i]) begin
        bit shadowed = 0;

        foreach (result[k]) shadowed |= result[k].shadows(full[i], care, value);
        if (shadowed) continue;
        result.push_back(full[i]);
        if (result.size() >= limit) break;
        if (full[i].covers(care, value)) break;
      end
    endfunction

    static function bit listed(rp_lkp_acl_entry entry, rp_lkp_acl_entry list[$]);
      foreach (list[i]) if (list[i] == entry) return 1;
      return 0;
    endfunction

    static function void merge(ref rp_lkp_acl_entry into[$], input rp_lkp_acl_entry list[$]);
      foreach (list[i]) if (!listed(list[i], into)) into.push_back(list[i]);
    endfunction

    // ------------------------------------------------------------------------
    // Slots
    // ------------------------------------------------------------------------
    function bit [1:0] standby_bit();
      return active ? 2'b01 : 2'b10;
    endfunction

    function bit [1:0] active_bit();
      return active ? 2'b10 : 2'b01;
    endfunction

    function void stage_slot(int slot, int addr, rp_lkp_acl_entry entry, bit [447:0] word,
                             ref lkp_op_t ops[$]);
      write(RAM_SLOT0 + slot, addr, word, ops);
      staged_slot.push_back(slot);
      staged_addr.push_back(addr);
      staged_entry.push_back(entry);
    endfunction

    // Slots of a bucket that holds a new set. A deleted slot keeps only the
    // active bit and is cleared after the commit, a new one gets the standby
    // bit.
    function void rewrite_bucket(rp_lkp_acl_bucket bucket, rp_lkp_acl_entry wanted[$],
                                 ref lkp_op_t ops[$]);
      bit taken[SLOTS];

      for (int s = 0; s < SLOTS; s++) begin
        taken[s] = (bucket.slot[s] != null);
        if (taken[s] && !listed(bucket.slot[s], wanted))
          stage_slot(s, bucket.addr, null, bucket.slot[s].slot | active_bit(), ops);
      end
      foreach (wanted[i]) begin
        if (bucket.holds(wanted[i])) continue;
        for (int s = 0; s < SLOTS; s++) begin
          if (taken[s]) continue;
          taken[s] = 1;
          stage_slot(s, bucket.addr, wanted[i], wanted[i].slot | standby_bit(), ops);
          break;
        end
      end
    endfunction

    // New buckets for leaves that lost theirs, packed in tree order so that
    // neighbouring leaves share one bucket where their contents fit together
    function void place_leaves(ref lkp_op_t ops[$]);
      rp_lkp_acl_bucket open;
      rp_lkp_acl_entry  open_set[$];

      foreach (unplaced[i]) begin
        rp_lkp_acl_node leaf = unplaced[i];
        rp_lkp_acl_entry joined[$];

        joined = open_set;
        merge(joined, leaf.content);
        if (open == null || joined.size() > SLOTS) begin
          if (open != null) fill_bucket(open, open_set, ops);
          open = new();
          open.addr = bucket_ram.take(1);
          if (open.addr < 0) begin
            fail("no free bucket");
            open.addr = 0;
          end
          open_set = leaf.content;
        end else begin
          open_set = joined;
        end
        leaf.bucket = open;
        leaf.dirty  = 1;
        open.users.push_back(leaf);
      end
      if (open != null) fill_bucket(open, open_set, ops);
      unplaced.delete();
    endfunction

    function void fill_bucket(rp_lkp_acl_bucket bucket, rp_lkp_acl_entry set[$],
                              ref lkp_op_t ops[$]);
      for (int s = 0; s < SLOTS; s++) begin
        bucket.slot[s] = (s < set.size()) ? set[s] : null;
        if (bucket.slot[s] != null)
          stage_slot(s, bucket.addr, bucket.slot[s], bucket.slot[s].slot | standby_bit(), ops);
        else write(RAM_SLOT0 + s, bucket.addr, '0, ops);
      end
    endfunction

    function void leave_bucket(rp_lkp_acl_node leaf);
      rp_lkp_acl_bucket bucket = leaf.bucket;

      if (bucket == null) return;
      bucket.drop_user(leaf);
      if (bucket.users.size() == 0) freed_buckets.push_back(bucket);
      leaf.bucket = null;
      leaf.dirty  = 1;
    endfunction

    // ------------------------------------------------------------------------
    // Cut choice
    // ------------------------------------------------------------------------
    static function int field_lsb(int field);
      case (field)
        0: return AK_PORT;
        1: return AK_FLAGS;
        2: return AK_DSCP;
        3: return AK_L4V;
        4: return AK_DPORT;
        5: return AK_SPORT;
        6: return AK_PROTO;
        7: return AK_DST;
        default: return AK_SRC;
      endcase
    endfunction

    static function int field_msb(int field);
      case (field)
        0: return AK_FLAGS - 1;
        1: return AK_DSCP - 1;
        2: return AK_L4V - 1;
        3: return AK_L4V;
        4: return AK_SPORT - 1;
        5: return AK_PROTO - 1;
        6: return AK_DST - 1;
        7: return AK_SRC - 1;
        default: return AK_FAMILY - 1;
      endcase
    endfunction

    function void cut_counts(ref rp_lkp_acl_entry list[$], input acl_key_t care,
                             input acl_key_t value, input int offset, input int width,
                             output int counts[64]);
      int children = 1 << width;
      int mask = children - 1;
      bit port_cut = (offset >= AK_DPORT && offset < AK_PROTO);
      int port_lsb = (offset >= AK_SPORT) ? AK_SPORT : AK_DPORT;

      foreach (counts[j]) counts[j] = 0;
      foreach (list[i]) begin
        acl_key_t shifted_care = list[i].care >> offset;
        acl_key_t shifted_value = list[i].value >> offset;
        int       rule_care = int'(shifted_care[CUT_MAX-1:0]) & mask;
        int       rule_value = int'(shifted_value[CUT_MAX-1:0]) & mask;

        if (port_cut && list[i].ranged) begin
          bit [15:0] low = (port_lsb == AK_SPORT) ? list[i].rule.sport_lo : list[i].rule.dport_lo;
          bit [15:0] high = (port_lsb == AK_SPORT) ? list[i].rule.sport_hi : list[i].rule.dport_hi;

          for (int j = 0; j < children; j++) begin
            acl_key_t child_care = care;
            acl_key_t child_value = value;

            for (int b = 0; b < width; b++) begin
              child_care[offset+b]  = 1;
              child_value[offset+b] = j[b];
            end
            if (range_meets(child_care[port_lsb+:16], child_value[port_lsb+:16], low, high))
              counts[j]++;
          end
        end else if (port_cut) begin
          for (int j = 0; j < children; j++) counts[j]++;
        end else begin
          for (int j = 0; j < children; j++) begin
            if (((j ^ rule_value) & rule_care) == 0) counts[j]++;
          end
        end
      end
    endfunction

    // Expected buckets below a child of the given rule count and cut levels
    // left. The power above one charges the copies that further cuts will
    // make, and a child that may run out of levels is charged steeply.
    function real child_cost(int count, int cuts_left);
      real cost;
      real needed;

      if (count == 0) return 0.0;
      if (count <= SLOTS) return 1.0;
      if (cuts_left <= 0) return 1.0e6;
      cost   = (count / 3.0) ** cost_power;
      needed = $ln(count / 4.0) / $ln(2.0) / bits_per_level;
      if (needed > cuts_left) cost *= 4.0 ** (needed - cuts_left);
      return cost;
    endfunction

    // The cut with the fewest expected buckets and words below it
    function bit choose_cut(ref rp_lkp_acl_entry list[$], input acl_key_t care,
                            input acl_key_t value, input int level, output int best_offset,
                            output int best_width);
      acl_key_t seen_zero = '0;
      acl_key_t seen_one = '0;
      acl_key_t split;
      real      best_cost = 0.0;
      bit       found = 0;

      foreach (list[i]) begin
        seen_zero |= list[i].hint_care & ~list[i].value;
        seen_one |= list[i].hint_care & list[i].value;
      end
      split = seen_zero & seen_one & ~care;

      for (int field = 0; field < 9; field++) begin
        int tops = 0;

        for (int top = field_msb(field); top >= field_lsb(field) && tops < window_tops; top--) begin
          if (!split[top]) continue;
          tops++;
          for (int width = 1; width <= CUT_MAX; width++) begin
            int offset = top - width + 1;
            int counts[64];
            int largest = 0;
            real cost;

            if (offset < field_lsb(field) || care[offset]) break;
            cut_counts(list, care, value, offset, width, counts);
            cost = word_cost * (1 << width);
            for (int j = 0; j < (1 << width); j++) begin
              cost += child_cost(counts[j], levels - 2 - level);
              if (counts[j] > largest) largest = counts[j];
            end
            if (largest >= list.size()) continue;
            if (!found || cost < best_cost) begin
              best_cost   = cost;
              best_offset = offset;
              best_width  = width;
              found       = 1;
            end
          end
        end
      end
      return found;
    endfunction

    // ------------------------------------------------------------------------
    // Subtree build
    // ------------------------------------------------------------------------
    function void build_node(rp_lkp_acl_node node, input rp_lkp_acl_entry list[$]);
      int offset;
      int width;

      node.fresh = 1;
      node.dirty = 1;
      node.full  = list;
      contents(list, node.care, node.value, SLOTS + 1, node.content);
      if (node.content.size() <= SLOTS) begin
        node.cut = 0;
        if (node.content.size() > 0) unplaced.push_back(node);
        return;
      end
      if (node.level >= levels - 1 || !choose_cut(
              list, node.care, node.value, node.level, offset, width
          )) begin
        fail($sformatf("no cut for %0d rules at level %0d", list.size(), node.level));
        node.content.delete();
        return;
      end

      node.cut    = 1;
      node.offset = offset;
      node.width  = width;
      node.full.delete();
      node.content.delete();
      node.children.delete();
      for (int j = 0; j < (1 << width); j++) begin
        rp_lkp_acl_node child = new();
        rp_lkp_acl_entry child_list[$];

        child.serial = serials++;
        child.parent = node;
        child.level  = node.level + 1;
        child.care   = node.care;
        child.value  = node.value;
        for (int b = 0; b < width; b++) begin
          child.care[offset+b]  = 1;
          child.value[offset+b] = j[b];
        end
        foreach (list[i]) begin
          if (list[i].overlaps(child.care, child.value)) child_list.push_back(list[i]);
        end
        node.children.push_back(child);
        build_node(child, child_list);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Paths
    // ------------------------------------------------------------------------
    function void find_leaves(rp_lkp_acl_node node, rp_lkp_acl_entry entry,
                              ref rp_lkp_acl_node found[int]);
      if (!entry.overlaps(node.care, node.value)) return;
      if (!node.cut) begin
        found[node.serial] = node;
        return;
      end
      foreach (node.children[j]) find_leaves(node.children[j], entry, found);
    endfunction

    function void free_later(int level, int start, int count);
      freed_level.push_back(level);
      freed_start.push_back(start);
      freed_count.push_back(count);
    endfunction

    // Rewrite the child array of every node on a path to a changed word.
    // Returns whether the node's own word changed.
    function bit refresh(rp_lkp_acl_node node, ref lkp_op_t ops[$]);
      bit changed = 0;

      if (!node.cut) begin
        changed    = node.dirty;
        node.dirty = 0;
        node.fresh = 0;
        return changed;
      end
      foreach (node.children[j]) changed |= refresh(node.children[j], ops);
      if (!node.fresh && !changed) return 0;

      if (!node.fresh) free_later(node.level + 1, node.base, 1 << node.width);
      node.base = node_ram[node.level+1].take(1 << node.width);
      if (node.base < 0) begin
        fail($sformatf("no %0d free words at ACL level %0d", 1 << node.width, node.level + 1));
        node.base = 0;
      end
      foreach (node.children[j]) begin
        node.children[j].addr = node.base + j;
        write(RAM_ACL0 + node.level + 1, node.base + j, node.children[j].word(), ops);
      end
      node.fresh = 0;
      node.dirty = 0;
      return 1;
    endfunction

    static function acl_key_t root_care(bit family);
      acl_key_t care = '0;

      care[AK_FAMILY] = 1;
      if (!family) begin
        care[AK_SRC+32+:96] = '1;
        care[AK_DST+32+:96] = '1;
      end
      return care;
    endfunction

    static function acl_key_t root_value(bit family);
      acl_key_t value = '0;

      value[AK_FAMILY] = family;
      return value;
    endfunction

    // ------------------------------------------------------------------------
    // Trial builds and rebuilds
    // ------------------------------------------------------------------------
    function bit trial(rp_lkp_acl_entry list[$], acl_key_t care, acl_key_t value, int level);
      rp_lkp_acl_node node = new();
      int             waiting = unplaced.size();
      bit             held_failed = failed;
      string          held_failure = failure;

      node.serial = serials++;
      node.level  = level;
      node.care   = care;
      node.value  = value;
      trying      = 1;
      failed      = 0;
      build_node(node, list);
      trying = 0;
      while (unplaced.size() > waiting) void'(unplaced.pop_back());
      trial   = !failed;
      failed  = held_failed;
      failure = held_failure;
    endfunction

    // Live rules of one family once the change is made, in priority order
    function void family_list(int family, rp_lkp_acl_entry gone[$], rp_lkp_acl_entry coming[$],
                              ref rp_lkp_acl_entry all[$]);
      all.delete();
      foreach (live[id]) begin
        if (live[id].rule.family == family && !listed(live[id], gone)) insert_sorted(all, live[id]);
      end
      foreach (coming[i]) begin
        if (coming[i].rule.family == family) insert_sorted(all, coming[i]);
      end
    endfunction

    // Words and buckets below a node that is rebuilt, returned after the
    // commit. The node keeps its own word.
    function void discard_below(rp_lkp_acl_node node);
      if (!node.cut) begin
        if (node.bucket != null) leave_bucket(node);
        return;
      end
      if (!node.fresh) free_later(node.level + 1, node.base, 1 << node.width);
      foreach (node.children[j]) discard_below(node.children[j]);
    endfunction

    static function bit below_any(rp_lkp_acl_node node, rp_lkp_acl_node chosen[int]);
      for (rp_lkp_acl_node up = node; up != null; up = up.parent) begin
        if (chosen.exists(up.serial)) return 1;
      end
      return 0;
    endfunction

    static function void region_list(rp_lkp_acl_entry all[$], rp_lkp_acl_node node,
                                     ref rp_lkp_acl_entry list[$]);
      list.delete();
      foreach (all[i]) if (all[i].overlaps(node.care, node.value)) list.push_back(all[i]);
    endfunction

    // ------------------------------------------------------------------------
    // Changes
    // ------------------------------------------------------------------------
    function void change(lkp_rule_t added[$], bit [11:0] removed[$], ref lkp_op_t ops[$]);
      rp_lkp_acl_entry  gone         [$];
      rp_lkp_acl_entry  coming       [$];
      rp_lkp_acl_entry  next_full    [int] [$];
      rp_lkp_acl_node   affected     [int];
      rp_lkp_acl_bucket touched      [int];
      rp_lkp_acl_bucket in_place     [$];
      rp_lkp_acl_node   chosen       [int];
      bit               listed_family[2];
      rp_lkp_acl_entry  whole        [2]   [$];

      refused = 0;
      unplaced.delete();
      staged_slot.delete();
      staged_addr.delete();
      staged_entry.delete();
      freed_level.delete();
      freed_start.delete();
      freed_count.delete();
      freed_buckets.delete();

      // Rule versions out and in
      foreach (removed[i]) begin
        if (live.exists(removed[i]) && !listed(live[removed[i]], gone))
          gone.push_back(live[removed[i]]);
      end
      foreach (added[i]) begin
        rp_lkp_acl_entry entry;

        if (live.exists(added[i].id) && !listed(live[added[i].id], gone))
          gone.push_back(live[added[i].id]);
        foreach (coming[c]) begin
          if (coming[c].rule.id == added[i].id) begin
            coming.delete(c);
            break;
          end
        end
        entry = new(added[i], serials++);
        coming.push_back(entry);
      end

      // Leaves that see the change
      for (int family = 0; family < 2; family++) begin
        if (root[family] == null) begin
          bit any = 0;

          foreach (coming[i]) any |= (coming[i].rule.family == family);
          if (!any) continue;
          root[family]        = new();
          root[family].serial = serials++;
          root[family].care   = root_care(family);
          root[family].value  = root_value(family);
          root[family].addr   = -1;
          root[family].dirty  = 1;
        end
        foreach (gone[i]) begin
          if (gone[i].rule.family == family) find_leaves(root[family], gone[i], affected);
        end
        foreach (coming[i]) begin
          if (coming[i].rule.family == family) find_leaves(root[family], coming[i], affected);
        end
      end

      // New lists. A leaf that outgrows a bucket becomes a subtree, tried
      // first without touching the tables. Where that fails the lowest
      // ancestor whose subtree can be built again from scratch is rebuilt,
      // and where even the root fails the change is refused.
      foreach (affected[serial]) begin
        rp_lkp_acl_node  leaf = affected[serial];
        rp_lkp_acl_entry kept                           [$];
        rp_lkp_acl_entry content                        [$];
        int              family = leaf.value[AK_FAMILY];

        foreach (leaf.full[i]) if (!listed(leaf.full[i], gone)) kept.push_back(leaf.full[i]);
        foreach (coming[i]) begin
          if (coming[i].overlaps(leaf.care, leaf.value)) insert_sorted(kept, coming[i]);
        end
        next_full[serial] = kept;
        contents(kept, leaf.care, leaf.value, SLOTS + 1, content);
        if (content.size() <= SLOTS || below_any(leaf, chosen)) continue;
        if (trial(kept, leaf.care, leaf.value, leaf.level)) continue;

        if (!listed_family[family]) family_list(family, gone, coming, whole[family]);
        listed_family[family] = 1;
        for (rp_lkp_acl_node up = leaf.parent; up != null; up = up.parent) begin
          rp_lkp_acl_entry list[$];

          if (below_any(up, chosen)) break;
          region_list(whole[family], up, list);
          if (trial(list, up.care, up.value, up.level)) begin
            chosen[up.serial] = up;
            break;
          end
        end
        if (!below_any(leaf, chosen)) begin
          refused = 1;
          return;
        end
      end
      foreach (chosen[serial]) begin
        if (chosen[serial].parent != null && below_any(chosen[serial].parent, chosen))
          chosen.delete(serial);
      end

      foreach (gone[i]) live.delete(gone[i].rule.id);
      foreach (coming[i]) live[coming[i].rule.id] = coming[i];
      foreach (chosen[serial]) begin
        rp_lkp_acl_node node = chosen[serial];
        rp_lkp_acl_entry list[$];

        region_list(whole[node.value[AK_FAMILY]], node, list);
        discard_below(node);
        build_node(node, list);
      end

      foreach (affected[serial]) begin
        rp_lkp_acl_node leaf = affected[serial];

        if (below_any(leaf, chosen)) continue;
        leaf.full = next_full[serial];
        contents(leaf.full, leaf.care, leaf.value, SLOTS + 1, leaf.content);
        if (leaf.bucket != null) touched[leaf.bucket.addr] = leaf.bucket;
        if (leaf.content.size() > SLOTS || leaf.content.size() == 0) leave_bucket(leaf);
      end

      // Touched buckets change in place where the union of their users'
      // contents fits beside the slots that are deleted. Otherwise the
      // leaves that want new rules move out.
      foreach (touched[addr]) begin
        rp_lkp_acl_bucket bucket = touched[addr];
        rp_lkp_acl_entry  wanted                 [$];
        int               union_size;

        if (bucket.users.size() == 0) continue;
        foreach (bucket.users[i]) merge(wanted, bucket.users[i].content);
        union_size = bucket.held();
        foreach (wanted[i]) union_size += !bucket.holds(wanted[i]);
        if (union_size > SLOTS) begin
          rp_lkp_acl_node movers[$];

          foreach (bucket.users[i]) begin
            foreach (bucket.users[i].content[c]) begin
              if (!bucket.holds(bucket.users[i].content[c])) begin
                movers.push_back(bucket.users[i]);
                break;
              end
            end
          end
          foreach (movers[i]) begin
            leave_bucket(movers[i]);
            unplaced.push_back(movers[i]);
          end
          wanted.delete();
          foreach (bucket.users[i]) merge(wanted, bucket.users[i].content);
        end
        if (bucket.users.size() == 0) continue;
        rewrite_bucket(bucket, wanted, ops);
        in_place.push_back(bucket);
      end

      foreach (affected[serial]) begin
        rp_lkp_acl_node leaf = affected[serial];

        if (below_any(leaf, chosen) || leaf.bucket != null) continue;
        if (leaf.content.size() > SLOTS) build_node(leaf, leaf.full);
        else if (leaf.content.size() > 0 && !node_listed(leaf, unplaced)) unplaced.push_back(leaf);
      end
      place_leaves(ops);

      // Path copies and roots
      for (int family = 0; family < 2; family++) begin
        if (root[family] == null) continue;
        if (!refresh(root[family], ops)) continue;
        if (root[family].addr >= 0) free_later(0, root[family].addr, 1);
        root[family].addr = node_ram[0].take(1);
        if (root[family].addr < 0) begin
          fail("no free word at ACL level 0");
          root[family].addr = 0;
        end
        write(RAM_ACL0, root[family].addr, root[family].word(), ops);
        root_write(REG_ACL_NODE + 12'(4 * family), 32'h1_0000 | root[family].addr, ops);
      end

      commit(ops);
      active = !active;

      // Follow-up: both bits on new slots, deleted slots cleared
      foreach (staged_entry[p]) begin
        if (staged_entry[p] != null)
          write(RAM_SLOT0 + staged_slot[p], staged_addr[p], staged_entry[p].slot | 2'b11, ops);
        else write(RAM_SLOT0 + staged_slot[p], staged_addr[p], '0, ops);
      end
      foreach (in_place[b]) begin
        foreach (staged_addr[p]) begin
          if (staged_addr[p] == in_place[b].addr)
            in_place[b].slot[staged_slot[p]] = staged_entry[p];
        end
      end

      // Words left unreachable by the commit
      foreach (freed_level[i]) node_ram[freed_level[i]].give(freed_start[i], freed_count[i]);
      foreach (freed_buckets[i]) begin
        if (freed_buckets[i].users.size() == 0) bucket_ram.give(freed_buckets[i].addr, 1);
      end
    endfunction

    static function bit node_listed(rp_lkp_acl_node node, rp_lkp_acl_node list[$]);
      foreach (list[i]) if (list[i] == node) return 1;
      return 0;
    endfunction

    function void set_default(bit family, bit [15:0] action, ref lkp_op_t ops[$]);
      root_write(REG_ACL_DEFAULT + 12'(4 * family), {16'h0, action}, ops);
      commit(ops);
      active = !active;
    endfunction

  endclass

  // ==========================================================================
  // Rule generator
  // ==========================================================================

  // The generator draws from its own sequence so that every simulator builds
  // the same rule set from one seed
  class rp_lkp_acl_random;
    bit [63:0] state;

    function new(int seed);
      state = 64'h9E37_79B9_7F4A_7C15 ^ {32'h0, seed};
      repeat (4) void'(next());
    endfunction

    function bit [31:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32];
    endfunction

    function int below(int count);
      return int'(next() % count);
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction
  endclass

  // Settings of the campus rule set
  localparam int GEN_RULES = 1024;
  localparam int GEN_IPV6_PERCENT = 25;
  localparam int GEN_BUILDINGS = 16;
  localparam int GEN_VLANS = 64;
  localparam int GEN_SERVER_NETS = 16;
  localparam int GEN_SERVICE_NETS = 8;
  localparam int GEN_PROTECT_NETS = 4;
  localparam int GEN_SYN_NETS = 3;
  localparam int GEN_SERVER_HOSTS = 32;
  localparam int GEN_MANAGEMENT_NETS = 8;

  typedef enum {
    RULE_SERVICE,
    RULE_PROTECT,
    RULE_HOST,
    RULE_RANGE,
    RULE_BUILDING,
    RULE_ICMP,
    RULE_VOICE,
    RULE_SYN,
    RULE_PORT,
    RULE_GLOBAL
  } rule_kind_t;

  // Cumulative share of each kind, in percent
  function automatic rule_kind_t draw_kind(rp_lkp_acl_random random);
    int draw = random.below(100);

    if (draw < 40) return RULE_SERVICE;
    if (draw < 53) return RULE_PROTECT;
    if (draw < 61) return RULE_HOST;
    if (draw < 70) return RULE_RANGE;
    if (draw < 76) return RULE_BUILDING;
    if (draw < 83) return RULE_ICMP;
    if (draw < 89) return RULE_VOICE;
    if (draw < 93) return RULE_SYN;
    return RULE_PORT;
  endfunction

  // Campus addresses: users by building and VLAN, servers and management
  // in aggregates of their own
  function automatic bit [127:0] user_net(bit family, int building, int vlan);
    if (!family) return {96'h0, 8'd10, 8'(16 + building), 8'(vlan), 8'h0};
    return {32'h2001_0db8, 4'h1, 12'(building), 16'(vlan), 64'h0};
  endfunction

  function automatic bit [127:0] user_host(bit family, int building, int vlan, int host);
    bit [127:0] address = user_net(family, building, vlan);

    address[7:0] = 8'(20 + host);
    return address;
  endfunction

  function automatic bit [127:0] building_net(bit family, int building);
    if (!family) return {96'h0, 8'd10, 8'(16 + building), 16'h0};
    return {32'h2001_0db8, 4'h1, 12'(building), 80'h0};
  endfunction

  function automatic bit [127:0] server_net(bit family, int net);
    if (!family) return {96'h0, 8'd172, 8'd16, 8'(net), 8'h0};
    return {32'h2001_0db8, 16'hF000, 16'(net), 64'h0};
  endfunction

  function automatic bit [127:0] server_host(bit family, int net, int host);
    bit [127:0] address = server_net(family, net);

    address[7:0] = 8'(10 + host);
    return address;
  endfunction

  function automatic bit [127:0] management_net(bit family, int net);
    if (!family) return {96'h0, 8'd192, 8'd168, 8'(net), 8'h0};
    return {32'h2001_0db8, 16'hFF00, 16'(net), 64'h0};
  endfunction

  // Text naming the set of keys that a rule matches
  function automatic string match_key(lkp_rule_t rule);
    return $sformatf(
        "%0d %h %0d %h %0d %h %h %h %h %h %h %h %h %h %h %h %h %0d",
        rule.family,
        rule.src,
        rule.src_len,
        rule.dst,
        rule.dst_len,
        rule.proto,
        rule.proto_mask,
        rule.sport_lo,
        rule.sport_hi,
        rule.dport_lo,
        rule.dport_hi,
        rule.dscp,
        rule.dscp_mask,
        rule.flags,
        rule.flags_mask,
        rule.port,
        rule.port_mask,
        rule.l4_required
    );
  endfunction

  function automatic void generate_rules(int seed, ref lkp_rule_t rules[$]);
    rp_lkp_acl_random random = new(seed);
    bit used[bit [11:0]];
    int service_ports[10] = '{22, 53, 80, 123, 161, 389, 443, 445, 3389, 8080};
    int global_ports[4] = '{135, 137, 445, 1900};
    bit seen[string];

    rules.delete();
    while (rules.size() < GEN_RULES) begin
      lkp_rule_t         rule;
      rule_kind_t        kind = (rules.size() < 4) ? RULE_GLOBAL : draw_kind(random);
      bit                family = random.chance(GEN_IPV6_PERCENT);
      int                building = random.below(GEN_BUILDINGS);
      int                vlan = random.below(GEN_VLANS);
      int                net = random.below(GEN_SERVICE_NETS);
      int                protected_net = GEN_SERVICE_NETS + random.below(GEN_PROTECT_NETS);
      int                syn_net = GEN_SERVICE_NETS + GEN_PROTECT_NETS + random.below(GEN_SYN_NETS);
      int                host = random.below(GEN_SERVER_HOSTS);
      int                service = service_ports[random.below(10)];
      int                host_len = family ? 128 : 32;
      int                net_len = family ? 64 : 24;
      int                building_len = family ? 48 : 16;
      bit         [11:0] id;

      rule.action      = 16'(random.next());
      rule.family      = family;
      rule.l4_required = 0;
      rule.src         = '0;
      rule.src_len     = 0;
      rule.dst         = '0;
      rule.dst_len     = 0;
      rule.proto       = 0;
      rule.proto_mask  = 0;
      rule.sport_lo    = 0;
      rule.sport_hi    = 16'hFFFF;
      rule.dport_lo    = 0;
      rule.dport_hi    = 16'hFFFF;
      rule.dscp        = 0;
      rule.dscp_mask   = 0;
      rule.flags       = 0;
      rule.flags_mask  = 0;
      rule.port        = 0;
      rule.port_mask   = 0;

      case (kind)
        // VLAN to a server or server subnet, one service
        RULE_SERVICE: begin
          rule.prio        = 16'(1000 + random.below(8000));
          rule.src         = user_net(family, building, vlan);
          rule.src_len     = net_len;
          rule.proto       = (service == 53 || service == 123 || service == 161) ? 8'd17 : 8'd6;
          rule.proto_mask  = 8'hFF;
          rule.dport_lo    = 16'(service);
          rule.dport_hi    = 16'(service);
          rule.l4_required = 1;
          if (random.chance(60)) begin
            rule.dst     = server_host(family, net, host);
            rule.dst_len = host_len;
          end else begin
            rule.dst     = server_net(family, net);
            rule.dst_len = net_len;
          end
        end
        // Anyone to one service of a server
        RULE_PROTECT: begin
          rule.prio        = 16'(10000 + random.below(8000));
          rule.dst         = server_host(family, protected_net, host);
          rule.dst_len     = host_len;
          rule.proto       = (service == 53 || service == 123 || service == 161) ? 8'd17 : 8'd6;
          rule.proto_mask  = 8'hFF;
          rule.dport_lo    = 16'(service);
          rule.dport_hi    = 16'(service);
          rule.l4_required = 1;
        end
        // Host pairs, any protocol
        RULE_HOST: begin
          rule.prio    = 16'(2000 + random.below(2000));
          rule.src     = user_host(family, building, vlan, random.below(200));
          rule.src_len = host_len;
          rule.dst     = server_host(family, protected_net, host);
          rule.dst_len = host_len;
        end
        // VLAN to a server subnet on a port range
        RULE_RANGE: begin
          rule.prio        = 16'(20000 + random.below(8000));
          rule.src         = user_net(family, building, vlan);
          rule.src_len     = net_len;
          rule.dst         = server_net(family, net);
          rule.dst_len     = net_len;
          rule.proto       = random.chance(70) ? 8'd6 : 8'd17;
          rule.proto_mask  = 8'hFF;
          rule.l4_required = 1;
          case (random.below(
              3
          ))
            0: begin
              rule.dport_lo = 16'd1024;
              rule.dport_hi = 16'hFFFF;
            end
            1: begin
              rule.dport_lo = 16'd8000;
              rule.dport_hi = 16'd8099;
            end
            default: begin
              rule.sport_lo = 16'd49152;
              rule.sport_hi = 16'hFFFF;
            end
          endcase
        end
        // Building to building, any protocol
        RULE_BUILDING: begin
          rule.prio    = 16'(30000 + random.below(8000));
          rule.src     = building_net(family, building);
          rule.src_len = building_len;
          rule.dst     = building_net(family, random.below(GEN_BUILDINGS));
          rule.dst_len = building_len;
        end
        // Echo from a VLAN to a server subnet
        RULE_ICMP: begin
          rule.prio       = 16'(40000 + random.below(8000));
          rule.proto      = family ? 8'd58 : 8'd1;
          rule.proto_mask = 8'hFF;
          rule.src        = user_net(family, building, vlan);
          rule.src_len    = net_len;
          rule.dst        = server_net(family, net);
          rule.dst_len    = net_len;
        end
        // Voice VLAN to the call servers, marked
        RULE_VOICE: begin
          rule.prio        = 16'(500 + random.below(500));
          rule.src         = user_net(family, building, vlan);
          rule.src_len     = net_len;
          rule.dst         = server_net(family, GEN_SERVER_NETS - 1);
          rule.dst_len     = net_len;
          rule.proto       = 8'd17;
          rule.proto_mask  = 8'hFF;
          rule.dport_lo    = 16'd16384;
          rule.dport_hi    = 16'd32767;
          rule.l4_required = 1;
          rule.dscp        = random.chance(70) ? 6'd46 : 6'd34;
          rule.dscp_mask   = 6'h3F;
        end
        // Connection opens from a building to a server subnet
        RULE_SYN: begin
          rule.prio        = 16'(100 + random.below(400));
          rule.src         = building_net(family, building);
          rule.src_len     = building_len;
          rule.dst         = server_net(family, syn_net);
          rule.dst_len     = net_len;
          rule.proto       = 8'd6;
          rule.proto_mask  = 8'hFF;
          rule.flags       = 8'h02;
          rule.flags_mask  = 8'h12;
          rule.l4_required = 1;
        end
        // Management access by ingress port or port group
        RULE_PORT: begin
          rule.prio       = 16'(50000 + random.below(8000));
          rule.port       = 5'(random.below(18));
          rule.port_mask  = random.chance(60) ? 5'h1F : 5'h1C;
          rule.dst        = management_net(family, random.below(GEN_MANAGEMENT_NETS));
          rule.dst_len    = net_len;
          rule.proto      = 8'd6;
          rule.proto_mask = 8'hFF;
          if (random.chance(50)) begin
            rule.dport_lo    = 16'd22;
            rule.dport_hi    = 16'd22;
            rule.l4_required = 1;
          end
        end
        // Ports blocked towards every user, one rule each
        default: begin
          int port = global_ports[rules.size()];

          family           = 0;
          rule.family      = 0;
          rule.dst         = {96'h0, 8'd10, 8'd16, 16'h0};
          rule.dst_len     = 12;
          rule.prio        = 16'(10 + 10 * rules.size());
          rule.proto       = (port == 137 || port == 1900) ? 8'd17 : 8'd6;
          rule.proto_mask  = 8'hFF;
          rule.dport_lo    = 16'(port);
          rule.dport_hi    = 16'(port);
          rule.l4_required = 1;
        end
      endcase

      // Every rule matches a set of its own
      begin
        string match = match_key(rule);

        if (seen.exists(match)) continue;
        seen[match] = 1;
      end
      do id = 12'(1 + random.below(4095)); while (used.exists(id));
      used[id] = 1;
      rule.id  = id;
      rules.push_back(rule);
    end
  endfunction

endpackage
