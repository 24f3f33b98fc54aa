// ============================================================================
// rp_lkp_capacity.sv : table RAM capacity study of the default build
// ============================================================================
`include "rp_lkp_defs.vh"

module rp_lkp_capacity;
  import rp_lkp_types_pkg::*;
  import rp_lkp_route_pkg::*;
  import rp_lkp_acl_pkg::*;

  // verilog_format: off
  localparam int TRIE_WIDTH    = `RP_LKP_TNODE_W;
  localparam int RESULT_WIDTH  = `RP_LKP_RDATA_W;
  localparam int ACL_WIDTH     = `RP_LKP_ANODE_W;
  localparam int SLOT_WIDTH    = `RP_LKP_SLOT_W;
  localparam longint BUDGET    = 6 * 1024 * 1024;
  // verilog_format: on

  lkp_build_t chosen;
  lkp_build_t open_build;
  rp_lkp_trie_manager trie;
  rp_lkp_acl_manager acl;
  rp_lkp_route_generator generator;
  rp_lkp_random random;
  lkp_route_t present[$];
  lkp_route_t spares[$];
  int present_index[bit [140:0]];
  bit [11:0] rule_ids[$];
  lkp_rule_t live_rules[bit [11:0]];
  bit signatures[string];
  lkp_rule_t spare_rules[$];
  int unsigned commits;
  int unsigned commands;
  int unsigned refusals;
  int loaded_routes;
  int loaded_rules;

  // ==========================================================================
  // Route list kept for the random changes
  // ==========================================================================
  function automatic bit [140:0] route_key(lkp_route_t route);
    return {route.family, route.vrf, 8'(route.len), route.prefix};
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

  function automatic void drop(int index);
    present_index.delete(route_key(present[index]));
    present[index] = present[present.size()-1];
    void'(present.pop_back());
    if (index < present.size()) present_index[route_key(present[index])] = index;
  endfunction

  // Every COMMIT of a route change flips the banks under the ACL manager too
  function automatic void count_ops(ref lkp_op_t ops[$], input bit route_side);
    foreach (ops[i]) begin
      if (ops[i].kind != LKP_OP_CMD) continue;
      commands++;
      if (ops[i].cmd_op == `RP_LKP_OP_COMMIT) begin
        commits++;
        if (route_side) acl.note_commit();
      end
    end
  endfunction

  function automatic void route_change(lkp_route_t route, bit add);
    lkp_op_t ops[$];
    if (add) trie.add(route, ops);
    else trie.remove(route, ops);
    count_ops(ops, 1);
  endfunction

  function automatic bit acl_change(lkp_rule_t added[$], bit [11:0] removed[$]);
    lkp_op_t ops[$];
    acl.change(added, removed, ops);
    if (acl.refused) begin
      refusals++;
      $error("ACL manager refused a change");
      return 0;
    end
    count_ops(ops, 0);
    return 1;
  endfunction

  // ==========================================================================
  // Rule list kept for the random changes
  // ==========================================================================
  // Rules with one match set would share every leaf, and more than four of
  // them fit no bucket, so a spare rule joins only with a match set of its own.
  function automatic void take_rule(lkp_rule_t rule);
    rule_ids.push_back(rule.id);
    live_rules[rule.id] = rule;
    signatures[match_key(rule)] = 1;
  endfunction

  // ==========================================================================
  // Report
  // ==========================================================================
  function automatic int unsigned chosen_depth(int ram);
    if (ram < MAX_LEVELS) return (ram < chosen.trie_levels) ? chosen.trie_depth[ram] : 0;
    if (ram == `RP_LKP_RAM_RESULT) return chosen.result_depth;
    if (ram >= `RP_LKP_RAM_SLOT0 && ram < `RP_LKP_RAM_SLOT0 + 4) return chosen.buckets;
    if (ram >= `RP_LKP_RAM_ACL0)
      return (ram - `RP_LKP_RAM_ACL0 < chosen.acl_levels) ?
          chosen.acl_depth[ram-`RP_LKP_RAM_ACL0] : 0;
    return 0;
  endfunction

  function automatic int unsigned width_of(int ram);
    if (ram < MAX_LEVELS) return TRIE_WIDTH;
    if (ram == `RP_LKP_RAM_RESULT) return RESULT_WIDTH;
    if (ram >= `RP_LKP_RAM_SLOT0 && ram < `RP_LKP_RAM_SLOT0 + 4) return SLOT_WIDTH;
    return ACL_WIDTH;
  endfunction

  function automatic string ram_name(int ram);
    if (ram < MAX_LEVELS) return $sformatf("trie level %0d", ram);
    if (ram == `RP_LKP_RAM_RESULT) return "route result";
    if (ram >= `RP_LKP_RAM_SLOT0 && ram < `RP_LKP_RAM_SLOT0 + 4)
      return $sformatf("slot RAM %0d", ram - `RP_LKP_RAM_SLOT0);
    return $sformatf("ACL level %0d", ram - `RP_LKP_RAM_ACL0);
  endfunction

  function automatic string pad(string text, int width);
    while (text.len() < width) text = {text, " "};
    return text;
  endfunction

  function automatic bit in_build(int ram);
    if (ram < MAX_LEVELS) return ram < chosen.trie_levels;
    if (ram == `RP_LKP_RAM_RESULT) return 1;
    if (ram >= `RP_LKP_RAM_SLOT0 && ram < `RP_LKP_RAM_SLOT0 + 4) return 1;
    if (ram >= `RP_LKP_RAM_ACL0) return ram - `RP_LKP_RAM_ACL0 < chosen.acl_levels;
    return 0;
  endfunction

  // ==========================================================================
  // One load and its random changes
  // ==========================================================================
  function automatic void run(lkp_build_t build, int seed, int route_changes, int acl_changes,
                              int rule_chunk, output int unsigned load_words[32],
                              output int unsigned peak_words[32],
                              output int unsigned live_words[32]);
    lkp_route_t routes[$];
    lkp_rule_t rules[$];
    int unsigned route_words[32];
    int unsigned acl_words[32];

    present.delete();
    present_index.delete();
    spares.delete();
    rule_ids.delete();
    live_rules.delete();
    signatures.delete();
    spare_rules.delete();
    commits = 0;
    commands = 0;
    refusals = 0;
    trie = new(build);
    acl = new(build);
    generator = new(seed, 1);
    random = new(seed + 3000);

    // Default load
    generate_routes(seed, routes);
    generate_rules(seed, rules);
    loaded_routes = routes.size();
    loaded_rules  = rules.size();
    foreach (routes[i]) begin
      route_change(routes[i], 1);
      keep(routes[i]);
    end
    for (int first = 0; first < rules.size(); first += rule_chunk) begin
      lkp_rule_t chunk[$];
      bit [11:0] none[$];
      for (int i = first; i < first + rule_chunk && i < rules.size(); i++)
      chunk.push_back(rules[i]);
      if (acl_change(chunk, none)) foreach (chunk[i]) take_rule(chunk[i]);
    end
    trie.usage(route_words);
    acl.usage(acl_words);
    foreach (load_words[ram]) load_words[ram] = route_words[ram] + acl_words[ram];

    // Random route changes with ACL changes spread among them
    generate_rules(seed + 1, spare_rules);
    generator.generate_all(spares);
    for (int i = 0; i < route_changes; i++) begin
      lkp_route_t route;
      int index;

      // Data change, or a route swapped with a spare of the same plan
      index = random.below(present.size());
      route = present[index];
      if (random.below(10) == 0) begin
        route.data = 16'(random.below(65536));
        route_change(route, 1);
        keep(route);
      end else if (present.size() >= routes.size()) begin
        route_change(route, 0);
        drop(index);
        spares.push_back(route);
      end else begin
        index = random.below(spares.size());
        route = spares[index];
        spares[index] = spares[spares.size()-1];
        void'(spares.pop_back());
        if (!present_index.exists(route_key(route))) begin
          route_change(route, 1);
          keep(route);
        end
      end

      if (acl_changes > 0 && i % (route_changes / acl_changes) == 0) begin
        lkp_rule_t added[$];
        bit [11:0] removed[$];
        lkp_rule_t rule;
        int out;
        int spare;

        // One rule out to the spares, one spare in with a new ID
        out = random.below(rule_ids.size());
        do begin
          spare = random.below(spare_rules.size());
          rule  = spare_rules[spare];
        end while (signatures.exists(
            match_key(rule)
        ));
        if (random.below(4) == 0) rule.prio = 16'(random.below(60000));
        do rule.id = 12'(1 + random.below(4095)); while (live_rules.exists(rule.id));
        removed.push_back(rule_ids[out]);
        added.push_back(rule);

        // A refused change leaves the rule list as it was
        if (acl_change(added, removed)) begin
          spare_rules.delete(spare);
          signatures.delete(match_key(live_rules[rule_ids[out]]));
          spare_rules.push_back(live_rules[rule_ids[out]]);
          live_rules.delete(rule_ids[out]);
          rule_ids.delete(out);
          take_rule(rule);
        end
      end
    end
    trie.usage(route_words);
    acl.usage(acl_words);
    foreach (peak_words[ram]) peak_words[ram] = route_words[ram] + acl_words[ram];
    trie.live_words(route_words);
    acl.usage_now(acl_words);
    foreach (live_words[ram]) live_words[ram] = route_words[ram] + acl_words[ram];
  endfunction

  // ==========================================================================
  // Study
  // ==========================================================================
  initial begin
    int unsigned load_words[32];
    int unsigned peak_words[32];
    int unsigned live_words[32];
    int unsigned fit_load[32];
    int unsigned fit_peak[32];
    int unsigned fit_live[32];
    int seed;
    int route_changes;
    int acl_changes;
    int rule_chunk;
    int problems;
    longint total;

    seed = 1;
    route_changes = 40000;
    acl_changes = 4000;
    rule_chunk = 1024;
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("ROUTE_CHANGES=%d", route_changes));
    void'($value$plusargs("ACL_CHANGES=%d", acl_changes));
    void'($value$plusargs("RULE_CHUNK=%d", rule_chunk));

    // Open build first, so that every peak is seen, then the default build,
    // which must take the same changes with no failure
    chosen = lkp_default_build();
    open_build = chosen;
    foreach (open_build.trie_depth[level]) open_build.trie_depth[level] = 65536;
    open_build.result_depth = 65536;
    foreach (open_build.acl_depth[level]) open_build.acl_depth[level] = 65536;
    open_build.buckets = 65536;
    run(open_build, seed, route_changes, acl_changes, rule_chunk, load_words, peak_words,
        live_words);
    problems = (trie.failures != 0 || acl.failed || refusals != 0);
    run(chosen, seed, route_changes, acl_changes, rule_chunk, fit_load, fit_peak, fit_live);
    $display(
        "Default build: %0d route allocation failures, %0d ACL failures, %0d refused ACL changes",
        trie.failures, acl.failed, refusals);
    if (trie.failures != 0 || acl.failed || refusals != 0) problems++;

    // Table of words per RAM
    $display("");
    $display("Capacity study, seed %0d: %0d routes and %0d rules loaded", seed, loaded_routes,
             loaded_rules);
    $display("%0d route changes, %0d ACL changes, %0d commands, %0d commits", route_changes,
             acl_changes, commands, commits);
    $display("%s %6s %10s %10s %10s %10s %12s", pad("RAM", 14), "Width", "Load", "Peak", "Live",
             "Size", "Bits");
    total = 0;
    for (int ram = 0; ram < 32; ram++) begin
      longint bits;
      if (!in_build(ram)) continue;
      bits = longint'(chosen_depth(ram)) * width_of(ram);
      total += bits;
      $display("%s %6d %10d %10d %10d %10d %12d", pad(ram_name(ram), 14), width_of(ram),
               load_words[ram], peak_words[ram], live_words[ram], chosen_depth(ram), bits);
      if (peak_words[ram] > chosen_depth(ram)) begin
        problems++;
        $error("%s needs %0d words, the build has %0d", ram_name(ram), peak_words[ram],
               chosen_depth(ram));
      end
    end
    $display("Total table RAM %0d bits, %0.3f Mbit of %0.3f", total, real'(total) / 1048576.0,
             real'(BUDGET) / 1048576.0);
    if (total > BUDGET) begin
      problems++;
      $error("table RAM over the budget");
    end
    if (problems == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
