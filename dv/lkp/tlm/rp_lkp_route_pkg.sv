// ============================================================================
// rp_lkp_route_pkg.sv : route model, trie manager and route generator
// ============================================================================
`include "rp_lkp_defs.vh"

package rp_lkp_route_pkg;
  import rp_lkp_types_pkg::*;

  // ==========================================================================
  // Trie geometry
  // ==========================================================================
  // verilog_format: off
  localparam int STRIDE      = `RP_LKP_STRIDE;
  localparam int IBM_BITS    = `RP_LKP_TN_IBM_W;
  localparam int EBM_BITS    = `RP_LKP_TN_EBM_W;
  localparam int NODE_BITS   = `RP_LKP_TNODE_W;
  localparam int MAX_LEVELS  = `RP_LKP_MAX_TRIE;
  localparam int MAX_ARRAY   = IBM_BITS;
  localparam int ADDR_SPACE  = 1 << `RP_LKP_TADDR_W;
  localparam int V4_MAX_LEN  = 32;
  localparam int V6_MAX_LEN  = 64;
  localparam int RAM_RESULT  = `RP_LKP_RAM_RESULT;
  localparam int V4_LEVELS   = `RP_LKP_IPV4_LEVELS;
  // verilog_format: on

  typedef bit [`RP_LKP_WALK_W-1:0] walk_key_t;
  typedef bit [NODE_BITS-1:0] node_word_t;

  // ==========================================================================
  // Default build
  // ==========================================================================
  function automatic lkp_build_t lkp_default_build();
    lkp_build_t build;
    build.vrfs = 16;
    build.trie_levels = 11;
    build.trie_depth = '{64, 128, 256, 768, 2560, 7168, 256, 512, 1280, 1024, 1280};
    build.result_depth = 28672;
    build.acl_levels = 8;
    build.acl_depth = '{64, 256, 512, 1024, 1024, 1024, 1024, 2560};
    build.buckets = 1024;
    return build;
  endfunction

  // ==========================================================================
  // Prefix helpers
  // ==========================================================================
  function automatic int max_length(bit family);
    return family ? V6_MAX_LEN : V4_MAX_LEN;
  endfunction

  // An IPv4 prefix sits in bits 31:0 like the address, an IPv6 prefix in the
  // top bits of 127:0. Bits past the length are cleared.
  function automatic bit [127:0] normalize(bit family, bit [127:0] prefix, int len);
    bit [127:0] mask;
    mask = '0;
    if (len > 0) begin
      if (family) mask = {128{1'b1}} << (128 - len);
      else mask = {96'b0, {32{1'b1}} << (32 - len)};
    end
    return prefix & mask;
  endfunction

  function automatic walk_key_t walk_key(bit family, bit [127:0] address);
    if (family) return address[127:62];
    return {address[31:0], 34'b0};
  endfunction

  function automatic int unsigned chunk(walk_key_t walk, int level);
    return int'((walk >> (60 - STRIDE * level)) & 66'h3F);
  endfunction

  function automatic int unsigned last_level(bit family, int unsigned trie_levels);
    int unsigned levels;
    levels = family ? trie_levels : ((trie_levels < V4_LEVELS) ? trie_levels : V4_LEVELS);
    return levels - 1;
  endfunction

  function automatic string route_text(lkp_route_t route);
    if (route.family)
      return $sformatf("vrf %0d %h/%0d", route.vrf, route.prefix[127:64], route.len);
    return $sformatf(
        "vrf %0d %0d.%0d.%0d.%0d/%0d",
        route.vrf,
        route.prefix[31:24],
        route.prefix[23:16],
        route.prefix[15:8],
        route.prefix[7:0],
        route.len
    );
  endfunction

  // ==========================================================================
  // Seeded generator
  // ==========================================================================
  // SplitMix64, so every simulator draws the same tables from one seed
  class rp_lkp_random;
    bit [63:0] state;

    function new(int seed);
      state = 64'h5DEE_CE66_D1CE_4E5B ^ {32'h0, seed};
    endfunction

    function bit [63:0] next64();
      bit [63:0] value;
      state += 64'h9E37_79B9_7F4A_7C15;
      value = state;
      value = (value ^ (value >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      value = (value ^ (value >> 27)) * 64'h94D0_49BB_1331_11EB;
      return value ^ (value >> 31);
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return int'(next64() % limit);
    endfunction

    function int unsigned between(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit [127:0] bits128();
      return {next64(), next64()};
    endfunction
  endclass

  // ==========================================================================
  // Reference model
  // ==========================================================================
  class rp_lkp_route_model;
    typedef bit [140:0] route_key_t;
    typedef struct {
      int unsigned n;
      bit          present;
      bit [15:0]   data;
    } change_t;

    change_t history[route_key_t][$];
    bit used_length[2][16][V6_MAX_LEN+1];

    function route_key_t key_of(bit family, bit [3:0] vrf, bit [127:0] prefix, int len);
      return {family, vrf, 8'(len), normalize(family, prefix, len)};
    endfunction

    function bit check(lkp_route_t route);
      if (route.len < 0 || route.len > max_length(route.family)) begin
        $error("route model: prefix length %0d out of range", route.len);
        return 0;
      end
      return 1;
    endfunction

    function void record(int unsigned n, lkp_route_t route, bit present);
      change_t change;
      change.n = n;
      change.present = present;
      change.data = present ? route.data : 16'h0;
      history[key_of(route.family, route.vrf, route.prefix, route.len)].push_back(change);
      used_length[route.family][route.vrf][route.len] = 1;
    endfunction

    function void add(int unsigned n, lkp_route_t route);
      if (check(route)) record(n, route, 1);
    endfunction

    function void remove(int unsigned n, lkp_route_t route);
      if (check(route)) record(n, route, 0);
    endfunction

    // Longest prefix present at full sequence n
    function void lookup(bit family, bit [3:0] vrf, bit [127:0] dst, int unsigned n, output bit hit,
                         output bit [7:0] len, output bit [15:0] data);
      hit  = 0;
      len  = 0;
      data = 0;
      for (int length = max_length(family); length >= 0; length--) begin
        route_key_t key;
        if (!used_length[family][vrf][length]) continue;
        key = key_of(family, vrf, dst, length);
        if (!history.exists(key)) continue;
        for (int i = history[key].size() - 1; i >= 0; i--) begin
          if (history[key][i].n <= n) begin
            if (history[key][i].present) begin
              hit  = 1;
              len  = 8'(length);
              data = history[key][i].data;
              return;
            end
            break;
          end
        end
      end
    endfunction
  endclass

  // ==========================================================================
  // Word allocator of one RAM
  // ==========================================================================
  // Free runs are kept by start and by end, so a freed array merges with the
  // free words on either side at once, and by size for a best fit. A run
  // longer than any array sits in the last size list.
  class rp_lkp_word_pool;
    int unsigned depth;
    int unsigned top;
    int unsigned peak;
    int unsigned live;
    int unsigned run_size[int unsigned];
    int unsigned run_start[int unsigned];
    bit by_size[MAX_ARRAY+2][int unsigned];

    function new(int unsigned depth);
      this.depth = (depth > ADDR_SPACE) ? ADDR_SPACE : depth;
    endfunction

    function int unsigned size_list(int unsigned size);
      return (size > MAX_ARRAY) ? MAX_ARRAY + 1 : size;
    endfunction

    function void insert_run(int unsigned start, int unsigned size);
      run_size[start] = size;
      run_start[start+size] = start;
      by_size[size_list(size)][start] = 1;
    endfunction

    function void delete_run(int unsigned start);
      int unsigned size;
      size = run_size[start];
      run_size.delete(start);
      run_start.delete(start + size);
      by_size[size_list(size)].delete(start);
    endfunction

    function int alloc(int unsigned size);
      int unsigned start;
      int unsigned found;
      if (size == 0) return 0;

      // Best fit among free runs
      for (int unsigned list = size; list <= MAX_ARRAY + 1; list++) begin
        if (by_size[list].first(start)) begin
          found = run_size[start];
          delete_run(start);
          if (found > size) insert_run(start + size, found - size);
          live += size;
          return int'(start);
        end
      end

      // Fresh words above the used region
      if (top + size <= depth) begin
        start = top;
        top += size;
        if (top > peak) peak = top;
        live += size;
        return int'(start);
      end
      return -1;
    endfunction

    function void free_words(int unsigned address, int unsigned size);
      int unsigned start;
      int unsigned finish;
      if (size == 0) return;
      live -= size;
      start  = address;
      finish = address + size;
      if (run_start.exists(start)) begin
        start = run_start[start];
        delete_run(start);
      end
      if (run_size.exists(finish)) begin
        int unsigned next;
        next = finish;
        finish += run_size[next];
        delete_run(next);
      end
      if (finish == top) top = start;
      else insert_run(start, finish - start);
    endfunction
  endclass

  // ==========================================================================
  // Trie node as software keeps it
  // ==========================================================================
  class rp_lkp_trie_node;
    int unsigned level;
    int unsigned address;
    int unsigned result_base;
    int unsigned result_count;
    int unsigned child_base;
    int unsigned child_count;
    bit [IBM_BITS-1:0] ibm;
    bit [EBM_BITS-1:0] ebm;
    bit [15:0] data[IBM_BITS];
    rp_lkp_trie_node child[EBM_BITS];

    function new(int unsigned level);
      this.level = level;
    endfunction

    function bit empty();
      return ibm == 0 && ebm == 0;
    endfunction

    function node_word_t word();
      node_word_t value;
      value = '0;
      value[`RP_LKP_TN_RBASE_LSB+:`RP_LKP_TADDR_W] = result_base[`RP_LKP_TADDR_W-1:0];
      value[`RP_LKP_TN_CBASE_LSB+:`RP_LKP_TADDR_W] = child_base[`RP_LKP_TADDR_W-1:0];
      value[`RP_LKP_TN_IBM_LSB+:IBM_BITS] = ibm;
      value[`RP_LKP_TN_EBM_LSB+:EBM_BITS] = ebm;
      return value;
    endfunction
  endclass

  // ==========================================================================
  // Trie table manager
  // ==========================================================================
  class rp_lkp_trie_manager;
    lkp_build_t build;
    rp_lkp_word_pool level_pool[MAX_LEVELS];
    rp_lkp_word_pool result_pool;
    rp_lkp_trie_node root_node[];
    bit default_valid[];
    bit [15:0] default_data[];
    int unsigned routes;
    int unsigned failures;

    typedef struct {
      int unsigned ram;
      int unsigned address;
      int unsigned size;
    } array_t;
    array_t retired[$];

    function new(lkp_build_t build);
      this.build = build;
      for (int level = 0; level < MAX_LEVELS; level++)
        level_pool[level] = new((level < build.trie_levels) ? build.trie_depth[level] : 0);
      result_pool = new(build.result_depth);
      root_node = new[2 * build.vrfs];
      default_valid = new[2 * build.vrfs];
      default_data = new[2 * build.vrfs];
    endfunction

    // ------------------------------------------------------------------------
    // Operations
    // ------------------------------------------------------------------------
    function void push_write(ref lkp_op_t ops[$], input int unsigned ram, int unsigned address,
                             bit [447:0] data, bit visible);
      lkp_op_t op;
      op.kind = LKP_OP_STAGE;
      op.data = data;
      op.cmd_op = `RP_LKP_OP_WRITE;
      op.ram = 5'(ram);
      op.addr = 16'(address);
      op.reg_offset = '0;
      op.reg_value = '0;
      op.visible = 0;
      ops.push_back(op);
      op.kind = LKP_OP_CMD;
      op.visible = visible;
      ops.push_back(op);
    endfunction

    function void push_root(ref lkp_op_t ops[$], input bit [11:0] offset, bit [31:0] value);
      lkp_op_t op;
      op.kind = LKP_OP_ROOT;
      op.data = '0;
      op.cmd_op = '0;
      op.ram = '0;
      op.addr = '0;
      op.reg_offset = offset;
      op.reg_value = value;
      op.visible = 0;
      ops.push_back(op);
    endfunction

    function void push_commit(ref lkp_op_t ops[$]);
      lkp_op_t op;
      op.kind = LKP_OP_CMD;
      op.data = '0;
      op.cmd_op = `RP_LKP_OP_COMMIT;
      op.ram = '0;
      op.addr = '0;
      op.reg_offset = '0;
      op.reg_value = '0;
      op.visible = 1;
      ops.push_back(op);
    endfunction

    function void write_node(ref lkp_op_t ops[$], input rp_lkp_trie_node node, bit visible);
      push_write(ops, node.level, node.address, {226'b0, node.word()}, visible);
    endfunction

    // ------------------------------------------------------------------------
    // Word allocation
    // ------------------------------------------------------------------------
    function int unsigned alloc(int unsigned ram, int unsigned size);
      int address;
      if (ram == RAM_RESULT) address = result_pool.alloc(size);
      else address = level_pool[ram].alloc(size);
      if (address < 0) begin
        failures++;
        $error("trie manager: RAM %0d has no room for %0d words", ram, size);
        return 0;
      end
      return int'(address);
    endfunction

    // Words are freed only after the switching operation of their change
    function void retire(int unsigned ram, int unsigned address, int unsigned size);
      array_t item;
      if (size == 0) return;
      item.ram = ram;
      item.address = address;
      item.size = size;
      retired.push_back(item);
    endfunction

    function void free_retired();
      foreach (retired[i]) begin
        if (retired[i].ram == RAM_RESULT)
          result_pool.free_words(retired[i].address, retired[i].size);
        else level_pool[retired[i].ram].free_words(retired[i].address, retired[i].size);
      end
      retired.delete();
    endfunction

    // New result array in bitmap index order
    function void copy_results(ref lkp_op_t ops[$], input rp_lkp_trie_node node);
      int unsigned count;
      int unsigned base;
      int unsigned slot;
      retire(RAM_RESULT, node.result_base, node.result_count);
      count = $countones(node.ibm);
      base  = alloc(RAM_RESULT, count);
      slot  = 0;
      for (int index = 0; index < IBM_BITS; index++) begin
        if (node.ibm[index]) begin
          push_write(ops, RAM_RESULT, base + slot, {432'b0, node.data[index]}, 0);
          slot++;
        end
      end
      node.result_base  = base;
      node.result_count = count;
    endfunction

    // New child array in child index order, children keep their own words
    function void copy_children(ref lkp_op_t ops[$], input rp_lkp_trie_node node);
      int unsigned count;
      int unsigned base;
      int unsigned slot;
      retire(node.level + 1, node.child_base, node.child_count);
      count = $countones(node.ebm);
      base  = alloc(node.level + 1, count);
      slot  = 0;
      for (int index = 0; index < EBM_BITS; index++) begin
        if (node.ebm[index]) begin
          node.child[index].address = base + slot;
          write_node(ops, node.child[index], 0);
          slot++;
        end
      end
      node.child_base  = base;
      node.child_count = count;
    endfunction

    // ------------------------------------------------------------------------
    // Route checks
    // ------------------------------------------------------------------------
    function int unsigned root_index(lkp_route_t route);
      return route.family * build.vrfs + (route.vrf % build.vrfs);
    endfunction

    function bit accept(lkp_route_t route);
      if (route.len < 0 || route.len > max_length(route.family)) begin
        $error("trie manager: refused %s, length out of range", route_text(route));
        return 0;
      end
      if (route.len > 0 && (route.len - 1) / STRIDE > last_level(
              route.family, build.trie_levels
          )) begin
        $error("trie manager: refused %s, past the last trie level", route_text(route));
        return 0;
      end
      return 1;
    endfunction

    function void write_default(ref lkp_op_t ops[$], input int unsigned root);
      push_root(ops, `RP_LKP_REG_RT_DEFAULT + 12'(4 * root), {
                15'b0, default_valid[root], default_data[root]});
      push_commit(ops);
    endfunction

    function void write_root(ref lkp_op_t ops[$], input int unsigned root);
      bit [31:0] value;
      value = '0;
      if (root_node[root] != null) value = {15'b0, 1'b1, 16'(root_node[root].address)};
      push_root(ops, `RP_LKP_REG_RT_NODE + 12'(4 * root), value);
      push_commit(ops);
    endfunction

    // ------------------------------------------------------------------------
    // Route add
    // ------------------------------------------------------------------------
    function void add(lkp_route_t route, ref lkp_op_t ops[$]);
      int unsigned root;
      walk_key_t walk;
      int bottom_level;
      int unsigned index;
      int unsigned length;
      int deepest;
      rp_lkp_trie_node path[MAX_LEVELS];
      rp_lkp_trie_node node;
      rp_lkp_trie_node chain;

      if (!accept(route)) return;
      root = root_index(route);

      // Default route
      if (route.len == 0) begin
        if (!default_valid[root]) routes++;
        default_valid[root] = 1;
        default_data[root]  = route.data;
        write_default(ops, root);
        return;
      end

      walk = walk_key(route.family, normalize(route.family, route.prefix, route.len));
      bottom_level = (route.len - 1) / STRIDE;
      length = route.len - STRIDE * bottom_level;
      index = (1 << length) - 2 + (chunk(walk, bottom_level) >> (STRIDE - length));

      // Existing path
      deepest = -1;
      node = root_node[root];
      while (node != null) begin
        path[node.level] = node;
        deepest = node.level;
        if (deepest == bottom_level) break;
        node = node.child[chunk(walk, deepest)];
      end

      // Prefix in an existing node
      if (deepest == bottom_level) begin
        node = path[bottom_level];
        if (!node.ibm[index]) routes++;
        node.ibm[index]  = 1;
        node.data[index] = route.data;
        copy_results(ops, node);
        write_node(ops, node, 1);
        free_retired();
        return;
      end

      // New nodes below the deepest one, written bottom up
      routes++;
      chain = new(bottom_level);
      chain.ibm[index] = 1;
      chain.data[index] = route.data;
      copy_results(ops, chain);
      for (int level = bottom_level - 1; level > deepest; level--) begin
        node = new(level);
        node.ebm[chunk(walk, level)] = 1;
        node.child[chunk(walk, level)] = chain;
        chain.address = alloc(level + 1, 1);
        write_node(ops, chain, 0);
        node.child_base = chain.address;
        node.child_count = 1;
        chain = node;
      end

      // New level 0 node through the root, or one more child of a node
      if (deepest < 0) begin
        chain.address = alloc(0, 1);
        write_node(ops, chain, 0);
        root_node[root] = chain;
        write_root(ops, root);
      end else begin
        node = path[deepest];
        node.ebm[chunk(walk, deepest)] = 1;
        node.child[chunk(walk, deepest)] = chain;
        copy_children(ops, node);
        write_node(ops, node, 1);
      end
      free_retired();
    endfunction

    // ------------------------------------------------------------------------
    // Route remove
    // ------------------------------------------------------------------------
    function void remove(lkp_route_t route, ref lkp_op_t ops[$]);
      int unsigned root;
      walk_key_t walk;
      int bottom_level;
      int unsigned index;
      int unsigned length;
      int level;
      rp_lkp_trie_node path[MAX_LEVELS];
      rp_lkp_trie_node node;

      if (!accept(route)) return;
      root = root_index(route);

      // Default route
      if (route.len == 0) begin
        if (!default_valid[root]) begin
          $error("trie manager: remove of absent %s", route_text(route));
          return;
        end
        routes--;
        default_valid[root] = 0;
        default_data[root]  = 0;
        write_default(ops, root);
        return;
      end

      walk = walk_key(route.family, normalize(route.family, route.prefix, route.len));
      bottom_level = (route.len - 1) / STRIDE;
      length = route.len - STRIDE * bottom_level;
      index = (1 << length) - 2 + (chunk(walk, bottom_level) >> (STRIDE - length));

      node = root_node[root];
      for (level = 0; level <= bottom_level && node != null; level++) begin
        path[level] = node;
        if (level < bottom_level) node = node.child[chunk(walk, level)];
      end
      if (node == null || !node.ibm[index]) begin
        $error("trie manager: remove of absent %s", route_text(route));
        return;
      end
      routes--;
      node.ibm[index]  = 0;
      node.data[index] = 0;

      // Node keeps other prefixes or children
      if (!node.empty()) begin
        copy_results(ops, node);
        write_node(ops, node, 1);
        free_retired();
        return;
      end

      // Emptied nodes leave their parents, up to the first that stays
      level = bottom_level;
      while (level >= 0 && path[level].empty()) begin
        retire(RAM_RESULT, path[level].result_base, path[level].result_count);
        if (level > 0) begin
          path[level-1].ebm[chunk(walk, level-1)]   = 0;
          path[level-1].child[chunk(walk, level-1)] = null;
        end
        level--;
      end
      for (int emptied = level + 2; emptied <= bottom_level; emptied++)
      retire(emptied, path[emptied].address, 1);

      if (level < 0) begin
        retire(0, path[0].address, 1);
        root_node[root] = null;
        write_root(ops, root);
      end else begin
        copy_children(ops, path[level]);
        write_node(ops, path[level], 1);
      end
      free_retired();
    endfunction

    // ------------------------------------------------------------------------
    // Reports
    // ------------------------------------------------------------------------
    function void usage(output int unsigned words[32]);
      foreach (words[i]) words[i] = 0;
      for (int level = 0; level < MAX_LEVELS; level++) words[level] = level_pool[level].peak;
      words[RAM_RESULT] = result_pool.peak;
    endfunction

    function void live_words(output int unsigned words[32]);
      foreach (words[i]) words[i] = 0;
      for (int level = 0; level < MAX_LEVELS; level++) words[level] = level_pool[level].live;
      words[RAM_RESULT] = result_pool.live;
    endfunction
  endclass

  // ==========================================================================
  // Route generator
  // ==========================================================================
  // Each VRF gets the same campus plan: IPv4 under four /16 blocks of 10/8
  // and IPv6 under one /32 site prefix. The blocks come from the plan seed
  // alone, so a second generator with another salt draws spare routes of the
  // same plan for random changes.
  class rp_lkp_route_generator;
    rp_lkp_random plan;
    rp_lkp_random random;
    int unsigned vrfs;
    bit taken[bit [140:0]];

    // Prefixes per VRF
    // verilog_format: off
    localparam int V4_BLOCKS     = 4;
    localparam int V4_SUMMARIES  = 41;
    localparam int V4_SUBNETS    = 608;
    localparam int V4_LINKS      = 72;
    localparam int V4_SPLITS     = 24;
    localparam int V4_LOOPBACKS  = 110;
    localparam int V4_HOSTS      = 164;
    localparam int V6_BUILDINGS  = 4;
    localparam int V6_SITES      = 96;
    localparam int V6_MIDDLE     = 23;
    localparam int V6_SUBNETS    = 131;
    // verilog_format: on

    function new(int seed, int salt = 0, int unsigned vrfs = 16);
      plan = new(seed);
      random = new(seed + 7919 * (salt + 1));
      this.vrfs = vrfs;
    endfunction

    function bit place(ref lkp_route_t routes[$], input bit family, bit [3:0] vrf,
                       bit [127:0] prefix, int len);
      lkp_route_t route;
      bit [140:0] key;
      route.family = family;
      route.vrf = vrf;
      route.len = len;
      route.prefix = normalize(family, prefix, len);
      route.data = 16'(random.below(65536));
      key = {family, vrf, 8'(len), route.prefix};
      if (taken.exists(key)) return 0;
      taken[key] = 1;
      routes.push_back(route);
      return 1;
    endfunction

    function bit [127:0] v4(bit [31:0] address);
      return {96'b0, address};
    endfunction

    // ------------------------------------------------------------------------
    // IPv4 plan of one VRF
    // ------------------------------------------------------------------------
    function void ipv4(ref lkp_route_t routes[$], input bit [3:0] vrf);
      bit [7:0] block[V4_BLOCKS];
      bit [31:0] subnet[$];
      bit [31:0] base;
      int count;
      int start;
      int run;

      void'(place(routes, 0, vrf, 0, 0));
      for (int i = 0; i < V4_BLOCKS; i++) begin
        do block[i] = 8'(plan.below(256));
            while (!place(routes, 0, vrf, v4({8'd10, block[i], 16'd0}), 16));
      end

      // Building summaries
      count = 0;
      while (count < V4_SUMMARIES) begin
        int len;
        len  = random.between(20, 23);
        base = {8'd10, block[random.below(V4_BLOCKS)], 8'(random.below(256)), 8'd0};
        count += place(routes, 0, vrf, v4(base), len);
      end

      // Access subnets in runs of consecutive /24s
      count = 0;
      while (count < V4_SUBNETS) begin
        base = {8'd10, block[random.below(V4_BLOCKS)], 8'(random.below(240)), 8'd0};
        run  = random.between(4, 32);
        for (int i = 0; i < run && count < V4_SUBNETS; i++) begin
          bit [31:0] address;
          address = base + (i << 8);
          if (address[15:8] >= 8'd240) break;
          if (place(routes, 0, vrf, v4(address), 24)) begin
            count++;
            subnet.push_back(address);
          end
        end
      end

      // Point-to-point links, /31 and /30, in infrastructure /24s
      count = 0;
      start = 0;
      while (count < V4_LINKS) begin
        int len;
        len  = (count < V4_LINKS * 2 / 3) ? 31 : 30;
        base = {8'd10, block[0], 8'd250 + 8'(start / 64), 8'(start % 64 * 4)};
        count += place(routes, 0, vrf, v4(base), len);
        start++;
      end

      // Subnets split below /24
      count = 0;
      while (count < V4_SPLITS) begin
        int len;
        len  = random.between(25, 29);
        base = subnet[random.below(subnet.size())] | 32'(random.below(256));
        count += place(routes, 0, vrf, v4(base), len);
      end

      // Loopbacks in runs
      count = 0;
      while (count < V4_LOOPBACKS) begin
        base = {8'd10, block[0], 8'd255, 8'(random.below(256))};
        run  = random.between(8, 24);
        for (int i = 0; i < run && count < V4_LOOPBACKS; i++) begin
          if (base[7:0] + i > 255) break;
          count += place(routes, 0, vrf, v4(base + i), 32);
        end
      end

      // Host routes, a few in each of some subnets
      count = 0;
      while (count < V4_HOSTS) begin
        base = subnet[random.below(subnet.size())];
        run  = random.between(1, 6);
        for (int i = 0; i < run && count < V4_HOSTS; i++)
        count += place(routes, 0, vrf, v4(base | 32'(random.between(1, 254))), 32);
      end
    endfunction

    // ------------------------------------------------------------------------
    // IPv6 plan of one VRF
    // ------------------------------------------------------------------------
    function void ipv6(ref lkp_route_t routes[$], input bit [3:0] vrf);
      bit [31:0] site;
      bit [7:0] building[V6_BUILDINGS];
      bit [47:0] network[$];
      bit [63:0] base;
      int count;
      int run;

      void'(place(routes, 1, vrf, 0, 0));
      site = {16'h2001, 16'h0DB8 ^ 16'(plan.below(65536))};
      void'(place(routes, 1, vrf, {site, 96'b0}, 32));
      for (int i = 0; i < V6_BUILDINGS; i++) begin
        do building[i] = 8'(plan.below(256));
            while (!place(routes, 1, vrf, {site, building[i], 88'b0}, 40));
      end

      // Site networks in runs of consecutive /48s
      count = 0;
      while (count < V6_SITES) begin
        bit [7:0] first;
        bit [7:0] which;
        which = building[random.below(V6_BUILDINGS)];
        first = 8'(random.below(256));
        run   = random.between(4, 16);
        for (int i = 0; i < run && count < V6_SITES; i++) begin
          bit [47:0] address;
          if (first + i > 255) break;
          address = {site, which, 8'(first + i)};
          if (place(routes, 1, vrf, {address, 80'b0}, 48)) begin
            count++;
            network.push_back(address);
          end
        end
      end

      // Aggregates inside site networks
      count = 0;
      while (count < V6_MIDDLE) begin
        int len;
        len  = 52 + 4 * random.below(3);
        base = {network[random.below(network.size())], 16'(random.below(65536))};
        count += place(routes, 1, vrf, {base, 64'b0}, len);
      end

      // VLAN subnets in runs of consecutive /64s
      count = 0;
      while (count < V6_SUBNETS) begin
        bit [15:0] first;
        first = 16'(random.below(4096));
        run   = random.between(1, 16);
        base  = {network[random.below(network.size())], first};
        for (int i = 0; i < run && count < V6_SUBNETS; i++)
        count += place(routes, 1, vrf, {base + 64'(i), 64'b0}, 64);
      end
    endfunction

    function void generate_all(ref lkp_route_t routes[$]);
      for (int vrf = 0; vrf < vrfs; vrf++) ipv4(routes, 4'(vrf));
      for (int vrf = 0; vrf < vrfs; vrf++) ipv6(routes, 4'(vrf));
    endfunction

    // A route of the same length near a given one, for random changes: the
    // low bits of the prefix are redrawn, at most the last eight of them.
    function lkp_route_t neighbour(lkp_route_t route);
      lkp_route_t result;
      bit [127:0] noise;
      int bits;
      int lowest;
      result = route;
      bits = (route.len < 8) ? route.len : 8;
      lowest = (route.family ? 128 : 32) - route.len;
      noise = (bits == 0) ? '0 : (random.bits128() & ((128'd1 << bits) - 1)) << lowest;
      result.prefix = normalize(route.family, route.prefix ^ noise, route.len);
      result.data = 16'(random.below(65536));
      return result;
    endfunction
  endclass

  function automatic void generate_routes(int seed, ref lkp_route_t routes[$]);
    rp_lkp_route_generator generator;
    generator = new(seed);
    generator.generate_all(routes);
  endfunction

endpackage
