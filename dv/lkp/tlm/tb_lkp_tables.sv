// ============================================================================
// tb_lkp_tables.sv : trie manager against the route model, no RTL
// ============================================================================
`include "rp_lkp_defs.vh"

module tb_lkp_tables;
  import rp_lkp_types_pkg::*;
  import rp_lkp_route_pkg::*;

  // ==========================================================================
  // Table image played from the operations
  // ==========================================================================
  // Holds what the RAMs and root banks of the block would hold, and walks it
  // by the word formats alone. It also keeps a count of the references to
  // every reachable word, so that a write to a reachable word outside the
  // switching operation is caught.
  class table_image;
    lkp_build_t build;
    bit [447:0] stage;
    bit [221:0] node[MAX_LEVELS][int unsigned];
    bit [15:0] result[int unsigned];
    bit [31:0] root_node[2][32];
    bit [31:0] root_default[2][32];
    bit active;
    int unsigned commands;
    int unsigned reuses;
    int unsigned errors;
    int refs[int unsigned];
    bit written[int unsigned];

    function new(lkp_build_t build);
      this.build = build;
    endfunction

    function void fail(string text);
      errors++;
      $error("%s", text);
    endfunction

    function int unsigned word_key(int unsigned ram, int unsigned address);
      return ram * 65536 + address;
    endfunction

    function int unsigned depth_of(int unsigned ram);
      if (ram == `RP_LKP_RAM_RESULT) return build.result_depth;
      if (ram < build.trie_levels) return build.trie_depth[ram];
      return 0;
    endfunction

    // ------------------------------------------------------------------------
    // Reachable words
    // ------------------------------------------------------------------------
    function void reach_from(int unsigned level, int unsigned address, ref int unsigned found[$]);
      int unsigned stack_level  [$];
      int unsigned stack_address[$];
      stack_level.push_back(level);
      stack_address.push_back(address);
      while (stack_level.size() > 0) begin
        bit [221:0] word;
        int unsigned rbase;
        int unsigned cbase;
        level   = stack_level.pop_back();
        address = stack_address.pop_back();
        found.push_back(word_key(level, address));
        if (!node[level].exists(address)) begin
          fail($sformatf("reachable level %0d word %0d never written", level, address));
          continue;
        end
        word  = node[level][address];
        rbase = word[`RP_LKP_TN_RBASE_LSB+:16];
        cbase = word[`RP_LKP_TN_CBASE_LSB+:16];
        for (int i = 0; i < $countones(word[`RP_LKP_TN_IBM_LSB+:126]); i++)
        found.push_back(word_key(`RP_LKP_RAM_RESULT, rbase + i));
        for (int i = 0; i < $countones(word[`RP_LKP_TN_EBM_LSB+:64]); i++) begin
          stack_level.push_back(level + 1);
          stack_address.push_back(cbase + i);
        end
      end
    endfunction

    function void reach_roots(bit bank, bit select[32], ref int unsigned found[$]);
      for (int root = 0; root < 2 * build.vrfs; root++)
      if (select[root] && root_node[bank][root][16])
        reach_from(0, root_node[bank][root][15:0], found);
    endfunction

    function void count(ref int unsigned found[$], input int step);
      foreach (found[i]) begin
        if (!refs.exists(found[i])) refs[found[i]] = 0;
        refs[found[i]] += step;
        if (refs[found[i]] > 1)
          fail($sformatf("word %0d of RAM %0d reached twice", found[i] % 65536, found[i] / 65536));
        if (refs[found[i]] == 0) refs.delete(found[i]);
      end
    endfunction

    // ------------------------------------------------------------------------
    // One change played whole
    // ------------------------------------------------------------------------
    function void play(ref lkp_op_t ops[$], output int unsigned switch_index);
      int visible;
      bit root_written;
      bit committed;
      visible = 0;
      root_written = 0;
      committed = 0;
      switch_index = 0;
      foreach (ops[i]) begin
        lkp_op_t op;
        op = ops[i];
        visible += op.visible;
        case (op.kind)
          LKP_OP_STAGE: stage = op.data;
          LKP_OP_ROOT: begin
            int unsigned root;
            if (op.visible) fail("root write marked visible");
            if (committed) fail("root write after the commit of its change");
            root_written = 1;
            root = (op.reg_offset & 12'h07F) / 4;
            if (op.reg_offset >= `RP_LKP_REG_RT_NODE && op.reg_offset < `RP_LKP_REG_RT_DEFAULT)
              root_node[!active][root] = op.reg_value;
            else if (op.reg_offset >= `RP_LKP_REG_RT_DEFAULT &&
                     op.reg_offset < `RP_LKP_REG_RT_DEFAULT + 4 * 2 * build.vrfs)
              root_default[!active][root] = op.reg_value;
            else fail($sformatf("root write to offset %h", op.reg_offset));
          end
          LKP_OP_CMD: begin
            if (op.visible) switch_index = commands;
            commands++;
            if (op.cmd_op == `RP_LKP_OP_COMMIT) begin
              if (!op.visible) fail("commit not marked visible");
              committed = 1;
              commit();
            end else if (op.cmd_op == `RP_LKP_OP_WRITE) begin
              write(op.ram, op.addr, op.visible);
            end else fail($sformatf("operation %0d in a route change", op.cmd_op));
          end
          default: fail("unknown operation kind");
        endcase
      end
      if (visible != 1) fail($sformatf("change has %0d visible operations", visible));
      if (root_written && !committed) fail("root write in a change without a commit");
    endfunction

    function void write(int unsigned ram, int unsigned address, bit visible);
      int unsigned old_words[$];
      int unsigned new_words[$];
      int unsigned key;
      key = word_key(ram, address);
      if (address >= depth_of(ram)) begin
        fail($sformatf("write to RAM %0d word %0d past its depth", ram, address));
        return;
      end
      if (!visible && refs.exists(key))
        fail($sformatf("write to reachable word %0d of RAM %0d", address, ram));
      if (visible && (ram >= build.trie_levels || !refs.exists(key)))
        fail($sformatf("switching write to RAM %0d word %0d, not a reachable node", ram, address));
      if (!visible && written.exists(key)) reuses++;
      written[key] = 1;

      if (visible) reach_from(ram, address, old_words);
      if (ram == `RP_LKP_RAM_RESULT) result[address] = stage[15:0];
      else node[ram][address] = stage[221:0];
      if (visible) begin
        reach_from(ram, address, new_words);
        count(old_words, -1);
        count(new_words, 1);
      end
    endfunction

    function void commit();
      bit changed[32];
      int unsigned old_words[$];
      int unsigned new_words[$];
      foreach (changed[root])
      changed[root] = root_node[0][root] != root_node[1][root] ||
            root_default[0][root] != root_default[1][root];
      reach_roots(active, changed, old_words);
      active = !active;
      root_node[!active] = root_node[active];
      root_default[!active] = root_default[active];
      reach_roots(active, changed, new_words);
      count(old_words, -1);
      count(new_words, 1);
    endfunction

    // ------------------------------------------------------------------------
    // Walk by the interface formulas
    // ------------------------------------------------------------------------
    function void walk(bit family, bit [3:0] vrf, bit [127:0] dst, output bit hit,
                       output bit [7:0] len, output bit [15:0] data, output bit error);
      int unsigned root;
      bit [65:0] key;
      int last;
      int unsigned address;
      bit best;
      int unsigned best_address;
      int unsigned best_len;

      hit = 0;
      len = 0;
      data = 0;
      error = 0;
      best = 0;
      best_address = 0;
      best_len = 0;
      root = family * build.vrfs + vrf % build.vrfs;
      key = family ? dst[127:62] : {dst[31:0], 34'b0};
      last = family ? build.trie_levels - 1 : ((build.trie_levels < 6) ? build.trie_levels - 1 : 5);

      if (root_node[active][root][16]) begin
        address = root_node[active][root][15:0];
        for (int level = 0; level < build.trie_levels; level++) begin
          bit [221:0] word;
          bit [125:0] ibm;
          bit [63:0] ebm;
          int unsigned c;
          if (address >= build.trie_depth[level]) begin
            error = 1;
            break;
          end
          if (!node[level].exists(address)) begin
            fail($sformatf("walk reads unwritten level %0d word %0d", level, address));
            error = 1;
            break;
          end
          word = node[level][address];
          ibm = word[`RP_LKP_TN_IBM_LSB+:126];
          ebm = word[`RP_LKP_TN_EBM_LSB+:64];
          c = key[65-6*level-:6];
          for (int l = 6; l >= 1; l--) begin
            int unsigned i;
            i = (1 << l) - 2 + (c >> (6 - l));
            if (ibm[i]) begin
              best = 1;
              best_address = word[`RP_LKP_TN_RBASE_LSB+:16] +
                  $countones(ibm & ((126'd1 << i) - 126'd1));
              best_len = 6 * level + l;
              break;
            end
          end
          if (!ebm[c]) break;
          if (level == last) begin
            error = 1;
            break;
          end
          address = word[`RP_LKP_TN_CBASE_LSB+:16] + $countones(ebm & ((64'd1 << c) - 64'd1));
        end
      end
      if (error) return;

      if (best) begin
        if (best_address >= build.result_depth) error = 1;
        else if (!result.exists(best_address)) begin
          fail($sformatf("walk reads unwritten result word %0d", best_address));
          error = 1;
        end else begin
          hit  = 1;
          len  = 8'(best_len);
          data = result[best_address];
        end
      end else if (root_default[active][root][16]) begin
        hit  = 1;
        data = root_default[active][root][15:0];
      end
    endfunction
  endclass

  // ==========================================================================
  // Test state
  // ==========================================================================
  lkp_build_t build;
  rp_lkp_trie_manager manager;
  rp_lkp_route_model model;
  rp_lkp_route_generator generator;
  rp_lkp_random random;
  table_image image;
  lkp_route_t present[$];
  lkp_route_t spares[$];
  int present_index[bit [140:0]];
  int unsigned checks;
  int unsigned mismatches;

  typedef struct {
    bit family;
    bit [3:0] vrf;
    bit [127:0] dst;
    bit hit;
    bit [7:0] len;
    bit [15:0] data;
  } probe_t;

  function automatic bit [140:0] route_key(lkp_route_t route);
    return {
      route.family, route.vrf, 8'(route.len), normalize(route.family, route.prefix, route.len)
    };
  endfunction

  function automatic void keep(lkp_route_t route);
    bit [140:0] key;
    key = route_key(route);
    if (present_index.exists(key)) present[present_index[key]] = route;
    else begin
      present_index[key] = present.size();
      present.push_back(route);
    end
  endfunction

  function automatic void drop(lkp_route_t route);
    bit [140:0] key;
    int index;
    key = route_key(route);
    index = present_index[key];
    present[index] = present[present.size()-1];
    present_index[route_key(present[index])] = index;
    void'(present.pop_back());
    present_index.delete(key);
  endfunction

  // Address inside a prefix, low bits random
  function automatic bit [127:0] address_in(lkp_route_t route);
    bit [127:0] noise;
    noise = random.bits128();
    if (route.family) noise &= {128{1'b1}} >> route.len;
    else noise &= {96'b0, 32'hFFFF_FFFF >> route.len};
    return normalize(route.family, route.prefix, route.len) | noise;
  endfunction

  function automatic probe_t probe(bit family, bit [3:0] vrf, bit [127:0] dst);
    probe_t result;
    bit error;
    result.family = family;
    result.vrf = vrf;
    result.dst = family ? dst : {96'b0, dst[31:0]};
    image.walk(family, vrf, result.dst, result.hit, result.len, result.data, error);
    if (error) image.fail($sformatf("structure error on vrf %0d %h", vrf, result.dst));
    return result;
  endfunction

  function automatic void compare(probe_t seen, int unsigned n, string when);
    bit hit;
    bit [7:0] len;
    bit [15:0] data;
    model.lookup(seen.family, seen.vrf, seen.dst, n, hit, len, data);
    checks++;
    if (hit != seen.hit || len != seen.len || data != seen.data) begin
      mismatches++;
      $error("%s: family %0d vrf %0d dst %h at n %0d: walk %0d /%0d %h, model %0d /%0d %h", when,
             seen.family, seen.vrf, seen.dst, n, seen.hit, seen.len, seen.data, hit, len, data);
    end
  endfunction

  function automatic probe_t probe_near(lkp_route_t route);
    return probe(route.family, route.vrf, address_in(route));
  endfunction

  function automatic probe_t probe_any();
    bit family;
    family = random.below(4) == 0;
    if (present.size() > 0 && random.below(2) == 0)
      return probe_near(present[random.below(present.size())]);
    return probe(family, 4'(random.below(build.vrfs)), random.bits128());
  endfunction

  // ==========================================================================
  // One change through manager, image and model
  // ==========================================================================
  function automatic void change(lkp_route_t route, bit add, int probes);
    lkp_op_t ops[$];
    probe_t earlier[$];
    int unsigned switch_index;

    earlier.push_back(probe_near(route));
    earlier.push_back(probe_near(route));
    for (int i = 2; i < probes; i++) earlier.push_back(probe_any());

    if (add) manager.add(route, ops);
    else manager.remove(route, ops);
    image.play(ops, switch_index);
    if (add) begin
      model.add(switch_index + 1, route);
      keep(route);
    end else begin
      model.remove(switch_index + 1, route);
      drop(route);
    end

    foreach (earlier[i]) begin
      compare(earlier[i], switch_index, "before change");
      compare(probe(earlier[i].family, earlier[i].vrf, earlier[i].dst), image.commands,
              "after change");
    end
  endfunction

  function automatic void check_words(string when);
    int unsigned live[32];
    int unsigned reached[32];
    int unsigned found[$];
    bit all[32];
    manager.live_words(live);
    foreach (all[i]) all[i] = 1;
    image.reach_roots(image.active, all, found);
    foreach (found[i]) reached[found[i]/65536]++;
    if (found.size() != image.refs.size())
      image.fail($sformatf(
                 "%s: %0d words reachable, %0d counted", when, found.size(), image.refs.size()));
    foreach (live[ram])
    if (live[ram] != reached[ram])
      image.fail($sformatf(
                 "%s: RAM %0d has %0d words live in the manager, %0d reachable",
                 when,
                 ram,
                 live[ram],
                 reached[ram]
                 ));
  endfunction

  function automatic void report_usage(string when);
    int unsigned words[32];
    string text;
    manager.usage(words);
    text = "";
    for (int level = 0; level < build.trie_levels; level++)
    text = {text, $sformatf(" %0d", words[level])};
    $display("%s: %0d routes, peak words per level%s, result %0d", when, manager.routes, text,
             words[`RP_LKP_RAM_RESULT]);
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    lkp_route_t routes[$];
    int seed;
    int changes;
    int drained;

    if (!$value$plusargs("CHANGES=%d", changes)) changes = 4000;
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    build = lkp_default_build();
    manager = new(build);
    model = new();
    image = new(build);
    generator = new(seed, 1);
    random = new(seed + 2000);

    // Default load
    generate_routes(seed, routes);
    foreach (routes[i]) change(routes[i], 1, (i % 16 == 0) ? 4 : 2);
    report_usage("default load");
    check_words("default load");
    foreach (present[i]) compare(probe_near(present[i]), image.commands, "after load");
    for (int i = 0; i < 2000; i++) compare(probe_any(), image.commands, "after load");

    // Random adds, removes and data changes, adds mostly from spare routes
    // of the same plan and some next to loaded routes
    generator.generate_all(spares);
    for (int i = 0; i < changes; i++) begin
      lkp_route_t route;
      int pick;
      // Adds and removes balanced around the loaded count
      pick  = int'(random.below(90)) + (present.size() - routes.size()) / 8;
      route = present[random.below(present.size())];
      if (random.below(10) == 0) begin
        route.data = 16'(random.below(65536));
        change(route, 1, 4);
      end else if (pick < 45) begin
        int index;
        index = random.below(spares.size());
        if (random.below(4) == 0 || present_index.exists(route_key(spares[index])))
          route = generator.neighbour(route);
        else route = spares[index];
        change(route, 1, 4);
      end else begin
        change(route, 0, 4);
      end
    end
    report_usage("random changes");
    check_words("random changes");

    // Empty one root and load it again
    drained = 0;
    for (int i = present.size() - 1; i >= 0; i--) begin
      if (present[i].family == 1 && present[i].vrf == 4'(build.vrfs - 1)) begin
        routes.push_back(present[i]);
        change(present[i], 0, 3);
        drained++;
      end
    end
    if (image.root_node[image.active][2*build.vrfs-1] != 0 ||
        image.root_default[image.active][2*build.vrfs-1] != 0)
      image.fail("emptied root still valid");
    check_words("emptied root");
    for (int i = routes.size() - drained; i < routes.size(); i++) change(routes[i], 1, 3);
    check_words("reloaded root");

    // New data for every default route
    foreach (present[i]) begin
      lkp_route_t route;
      route = present[i];
      if (route.len != 0) continue;
      route.data = 16'(random.below(65536));
      change(route, 1, 3);
    end
    check_words("default routes");

    // Whole table
    foreach (present[i]) compare(probe_near(present[i]), image.commands, "final");
    for (int i = 0; i < 4000; i++) compare(probe_any(), image.commands, "final");
    report_usage("final");
    $display("%0d changes, %0d commands, %0d checks, %0d words reused", changes, image.commands,
             checks, image.reuses);

    if (image.reuses == 0) image.fail("no freed word was reused");
    if (manager.failures != 0) image.fail("manager ran out of words");
    if (mismatches == 0 && image.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches, %0d errors", mismatches, image.errors);
    $finish;
  end

endmodule
