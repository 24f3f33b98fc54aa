// ============================================================================
// tb_lkp_acl_tables.sv : ACL table manager against the reference model
// ============================================================================

module tb_lkp_acl_tables;

  import rp_lkp_types_pkg::*;
  import rp_lkp_acl_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int ACL_DEPTHS[8] = '{64, 256, 512, 1024, 1024, 1024, 1024, 1024};

  int unsigned               changes;
  int unsigned               keys;
  int unsigned               load_keys;
  int                        rule_seed;
  int                        load_rules;
  int                        chunk;
  int                        random_prio;
  int                        errors;
  int unsigned               checked;
  int unsigned               refusals;

  lkp_build_t                build;
  rp_lkp_acl_manager         manager;
  rp_lkp_acl_model           model;
  lkp_rule_t                 live        [int];
  int                        live_ids    [$];
  lkp_rule_t                 focus       [$];
  lkp_rule_t                 pool        [$];

  // ==========================================================================
  // Shadow of the block's tables
  // ==========================================================================
  bit                [447:0] stage;
  bit                [447:0] image       [int];
  bit                [ 31:0] acl_node_reg[2]   [2];
  bit                [ 31:0] acl_def_reg [2]   [2];
  bit                        active_bank;
  int unsigned               launched;

  function automatic int ram_key(int ram, int addr);
    return ram * 65536 + addr;
  endfunction

  function automatic int ram_depth(int ram);
    if (ram >= 20 && ram <= 23) return build.buckets;
    if (ram >= 24 && ram < 24 + build.acl_levels) return build.acl_depth[ram-24];
    return 0;
  endfunction

  function automatic int ram_width(int ram);
    return (ram >= 24) ? 30 : 438;
  endfunction

  function automatic void play(lkp_op_t op);
    case (op.kind)
      LKP_OP_STAGE: stage = op.data;
      LKP_OP_ROOT: begin
        bit standby = !active_bank;

        case (op.reg_offset)
          12'h200, 12'h204: acl_node_reg[standby][op.reg_offset[2]] = op.reg_value & 32'h1_FFFF;
          12'h208, 12'h20C: acl_def_reg[standby][op.reg_offset[2]] = op.reg_value & 32'hFFFF;
          default: fail($sformatf("root write to offset %h", op.reg_offset));
        endcase
      end
      default: begin
        launched++;
        case (op.cmd_op)
          2'd0: begin
            bit [447:0] word = stage;

            if (op.addr >= ram_depth(op.ram)) begin
              fail($sformatf("write to RAM %0d address %0d past its depth", op.ram, op.addr));
            end
            for (int b = ram_width(op.ram); b < 448; b++) word[b] = 0;
            image[ram_key(op.ram, op.addr)] = word;
          end
          2'd2: begin
            active_bank = !active_bank;
            acl_node_reg[!active_bank] = acl_node_reg[active_bank];
            acl_def_reg[!active_bank] = acl_def_reg[active_bank];
          end
          default: fail($sformatf("command op %0d", op.cmd_op));
        endcase
      end
    endcase
  endfunction

  // ==========================================================================
  // Walker over the shadow, from the word formats
  // ==========================================================================
  function automatic bit [316:0] walk_key(lkp_key_t key);
    bit [127:0] src = key.family ? key.src : {96'h0, key.src[31:0]};
    bit [127:0] dst = key.family ? key.dst : {96'h0, key.dst[31:0]};

    return {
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
  endfunction

  function automatic bit slot_hit(bit [447:0] slot, lkp_key_t key);
    int         width = key.family ? 128 : 32;
    int         source_len = slot[11:4];
    int         dest_len = slot[19:12];
    bit [127:0] source_mask;
    bit [127:0] dest_mask;
    bit [127:0] source = key.src;
    bit [127:0] dest = key.dst;

    if (slot[2] != key.family) return 0;
    if (source_len > width) source_len = width;
    if (dest_len > width) dest_len = width;
    source_mask = '0;
    dest_mask   = '0;
    for (int b = 0; b < source_len; b++) source_mask[width-1-b] = 1;
    for (int b = 0; b < dest_len; b++) dest_mask[width-1-b] = 1;
    if (((source ^ slot[147:20]) & source_mask) != 0) return 0;
    if (((dest ^ slot[275:148]) & dest_mask) != 0) return 0;
    if (((key.proto ^ slot[283:276]) & slot[291:284]) != 0) return 0;
    if (key.sport < slot[307:292] || key.sport > slot[323:308]) return 0;
    if (key.dport < slot[339:324] || key.dport > slot[355:340]) return 0;
    if (slot[3] && !key.l4_valid) return 0;
    if (((key.dscp ^ slot[361:356]) & slot[367:362]) != 0) return 0;
    if (((key.flags ^ slot[375:368]) & slot[383:376]) != 0) return 0;
    if (((key.port ^ slot[388:384]) & slot[393:389]) != 0) return 0;
    return 1;
  endfunction

  function automatic void walk(lkp_key_t key, bit bank, output bit hit, output bit [11:0] rule,
                               output bit [15:0] action, output string problem);
    bit [316:0] bits = walk_key(key);
    bit [ 31:0] root = acl_node_reg[bank][key.family];
    int         addr = root[15:0];
    int         bucket = -1;
    bit [ 15:0] best_prio;

    hit     = 0;
    rule    = 0;
    action  = acl_def_reg[bank][key.family][15:0];
    problem = "";
    if (!root[16]) return;

    for (int level = 0; level < build.acl_levels; level++) begin
      bit [447:0] word;
      int         kind;

      if (addr >= build.acl_depth[level]) begin
        problem = $sformatf("level %0d address %0d past the RAM", level, addr);
        return;
      end
      if (!image.exists(ram_key(24 + level, addr))) begin
        problem = $sformatf("level %0d address %0d never written", level, addr);
        return;
      end
      word = image[ram_key(24+level, addr)];
      kind = word[1:0];
      if (kind == 0) return;
      if (kind == 1) begin
        bucket = word[17:2];
        break;
      end
      if (kind == 3 || level == build.acl_levels - 1 || word[29:27] == 0 || word[29:27] > 6) begin
        problem = $sformatf("level %0d address %0d holds a bad node %h", level, addr, word[29:0]);
        return;
      end
      begin
        bit [322:0] wide = {6'h0, bits};
        bit [322:0] field = wide >> word[26:18];
        int         index = int'(field[5:0]) & ((1 << word[29:27]) - 1);

        addr = int'(word[17:2]) + index;
      end
    end
    if (bucket < 0) begin
      problem = "walk ran past the last level";
      return;
    end
    if (bucket >= build.buckets) begin
      problem = $sformatf("bucket %0d past the slot RAMs", bucket);
      return;
    end

    for (int s = 0; s < 4; s++) begin
      bit [447:0] slot;

      if (!image.exists(ram_key(20 + s, bucket))) begin
        problem = $sformatf("slot %0d of bucket %0d never written", s, bucket);
        return;
      end
      slot = image[ram_key(20+s, bucket)];
      if (!slot[bank] || !slot_hit(slot, key)) continue;
      if (hit && (slot[409:394] > best_prio ||
                  (slot[409:394] == best_prio && slot[421:410] > rule)))
        continue;
      hit       = 1;
      best_prio = slot[409:394];
      rule      = slot[421:410];
      action    = slot[437:422];
    end
  endfunction

  // ==========================================================================
  // Words that lookups can reach
  // ==========================================================================
  bit reachable[int];

  function automatic void mark_from(int level, int addr);
    bit [447:0] word;

    if (level >= build.acl_levels || !image.exists(ram_key(24 + level, addr))) return;
    reachable[ram_key(24+level, addr)] = 1;
    word = image[ram_key(24+level, addr)];
    if (word[1:0] == 2'd1) reachable[ram_key(20, word[17:2])] = 1;
    if (word[1:0] != 2'd2) return;
    for (int j = 0; j < (1 << word[29:27]); j++) mark_from(level + 1, word[17:2] + j);
  endfunction

  // Every word reachable from the active roots
  function automatic void mark_reachable();
    reachable.delete();
    for (int family = 0; family < 2; family++) begin
      if (acl_node_reg[active_bank][family][16])
        mark_from(0, acl_node_reg[active_bank][family][15:0]);
    end
  endfunction

  // A write outside the COMMIT must leave every word that lookups reach as
  // they see it: node words untouched, and a slot's word in the active bank
  // unchanged
  function automatic void play_hidden(string where, lkp_op_t op);
    if (op.kind == LKP_OP_CMD && op.cmd_op == 2'd0) begin
      int bucket_key = ram_key(20, op.addr);
      bit [447:0] old_word = image.exists(
          ram_key(op.ram, op.addr)
      ) ? image[ram_key(
          op.ram, op.addr
      )] : '0;
      bit [447:0] new_word = stage;

      for (int b = 438; b < 448; b++) new_word[b] = 0;
      if (op.ram >= 24 && reachable.exists(ram_key(op.ram, op.addr)))
        fail($sformatf("%s: write to reachable word %0d of RAM %0d", where, op.addr, op.ram));
      if (op.ram >= 20 && op.ram <= 23 && reachable.exists(
              bucket_key
          ) && (old_word[active_bank] != new_word[active_bank] ||
                (old_word[active_bank] && old_word[437:2] != new_word[437:2])))
        fail($sformatf(
             "%s: write changes slot %0d of reachable bucket %0d", where, op.ram - 20, op.addr));
    end
    play(op);
  endfunction

  // ==========================================================================
  // Keys
  // ==========================================================================
  function automatic bit [127:0] fit_prefix(bit [127:0] address, bit [127:0] prefix, int length,
                                            bit family);
    int width = family ? 128 : 32;

    if (length > width) length = width;
    for (int b = 0; b < length; b++) address[width-1-b] = prefix[width-1-b];
    return address;
  endfunction

  function automatic bit [15:0] in_range(bit [15:0] low, bit [15:0] high);
    return low + 16'($urandom % (int'(high) - int'(low) + 1));
  endfunction

  function automatic bit [127:0] random_address();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic lkp_key_t random_key();
    lkp_key_t  key;
    lkp_rule_t rule;
    int        ids  [$];

    key.tag      = 16'($urandom);
    key.vrf      = 4'($urandom);
    key.family   = $urandom % 4 == 0;
    key.src      = random_address();
    key.dst      = random_address();
    key.proto    = 8'($urandom);
    key.sport    = 16'($urandom);
    key.dport    = 16'($urandom);
    key.l4_valid = 1'($urandom);
    key.dscp     = 6'($urandom);
    key.flags    = 8'($urandom);
    key.port     = 5'($urandom);
    if ($urandom % 10 == 0 || live_ids.size() == 0) return key;

    // Aim at a rule of the change or a live rule, then now and then spoil
    // one field
    if (focus.size() > 0 && $urandom % 2 == 0) rule = focus[$urandom%focus.size()];
    else rule = live[live_ids[$urandom%live_ids.size()]];
    key.family   = rule.family;
    key.src      = fit_prefix(key.src, rule.src, rule.src_len, rule.family);
    key.dst      = fit_prefix(key.dst, rule.dst, rule.dst_len, rule.family);
    key.proto    = (key.proto & ~rule.proto_mask) | (rule.proto & rule.proto_mask);
    key.sport    = in_range(rule.sport_lo, rule.sport_hi);
    key.dport    = in_range(rule.dport_lo, rule.dport_hi);
    key.l4_valid = key.l4_valid | rule.l4_required;
    key.dscp     = (key.dscp & ~rule.dscp_mask) | (rule.dscp & rule.dscp_mask);
    key.flags    = (key.flags & ~rule.flags_mask) | (rule.flags & rule.flags_mask);
    key.port     = (key.port & ~rule.port_mask) | (rule.port & rule.port_mask);
    if ($urandom % 4 == 0) begin
      case ($urandom % 8)
        0: key.src[$urandom%(rule.family?128 : 32)] ^= 1;
        1: key.dst[$urandom%(rule.family?128 : 32)] ^= 1;
        2: key.proto = 8'($urandom);
        3: key.sport = 16'($urandom);
        4: key.dport = 16'($urandom);
        5: key.l4_valid = 0;
        6: key.flags = 8'($urandom);
        default: key.port = 5'($urandom);
      endcase
    end
    return key;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================
  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $error("%s", text);
  endfunction

  // The shadow seen through one bank against the model at sequence n
  function automatic void check_view(string where, bit bank, int unsigned n, int unsigned count);
    repeat (count) begin
      lkp_key_t        key = random_key();
      bit              want_hit;
      bit       [11:0] want_rule;
      bit       [15:0] want_action;
      bit              got_hit;
      bit       [11:0] got_rule;
      bit       [15:0] got_action;
      string           problem;

      model.lookup(key, n, want_hit, want_rule, want_action);
      walk(key, bank, got_hit, got_rule, got_action, problem);
      checked++;
      if (problem != "") begin
        fail($sformatf("%s, bank %0d: %s", where, bank, problem));
      end else if ({got_hit, got_rule, got_action} != {want_hit, want_rule, want_action}) begin
        fail($sformatf(
             {
               "%s, bank %0d, seq %0d: family %0d src %h dst %h proto %0d ports %0d %0d ",
               "l4 %0d dscp %0d flags %h port %0d: walk %0d %0d %h, model %0d %0d %h"
             },
             where,
             bank,
             n,
             key.family,
             key.src,
             key.dst,
             key.proto,
             key.sport,
             key.dport,
             key.l4_valid,
             key.dscp,
             key.flags,
             key.port,
             got_hit,
             got_rule,
             got_action,
             want_hit,
             want_rule,
             want_action
             ));
      end
    end
  endfunction

  // Play one op list: the standby view before the commit must already be
  // the new table, and both views after the follow-up writes
  function automatic void apply(string where, ref lkp_op_t ops[$], input lkp_rule_t added[$],
                                input bit [11:0] removed[$], input int default_family,
                                input bit [15:0] default_action);
    int unsigned seen = 0;
    int unsigned commit_index = 0;
    int          visible = -1;

    foreach (ops[i]) begin
      if (ops[i].visible) begin
        if (visible >= 0) fail($sformatf("%s: two visible ops", where));
        visible      = i;
        commit_index = launched + seen;
      end
      if (ops[i].kind == LKP_OP_CMD) seen++;
    end
    if (visible < 0 || ops[visible].kind != LKP_OP_CMD || ops[visible].cmd_op != 2'd2) begin
      fail($sformatf("%s: no visible COMMIT", where));
      return;
    end

    focus.delete();
    foreach (removed[i]) begin
      if (live.exists(removed[i])) focus.push_back(live[removed[i]]);
      model.remove(commit_index + 1, removed[i]);
      live.delete(removed[i]);
    end
    foreach (added[i]) begin
      if (live.exists(added[i].id)) focus.push_back(live[added[i].id]);
      focus.push_back(added[i]);
      model.add(commit_index + 1, added[i]);
      live[added[i].id] = added[i];
    end
    if (added.size() > 100) focus.delete();
    live_ids.delete();
    foreach (live[id]) live_ids.push_back(id);
    if (default_family >= 0) model.set_default(commit_index + 1, default_family[0], default_action);

    mark_reachable();
    for (int i = 0; i < visible; i++) play_hidden(where, ops[i]);
    check_view({where, ", staged"}, !active_bank, commit_index + 1, keys);
    check_view({where, ", before commit"}, active_bank, commit_index, keys);
    play(ops[visible]);
    check_view({where, ", after commit"}, active_bank, launched, keys);
    mark_reachable();
    for (int i = visible + 1; i < ops.size(); i++) play_hidden(where, ops[i]);
    check_view({where, ", after follow-up"}, active_bank, launched, keys);
    check_view({where, ", standby after follow-up"}, !active_bank, launched, keys / 2);
  endfunction

  // ==========================================================================
  // Changes
  // ==========================================================================

  // A COMMIT of another source, such as a route change, flips the banks
  // under the manager
  function automatic void foreign_commit();
    lkp_op_t op;

    op.kind       = LKP_OP_CMD;
    op.data       = '0;
    op.cmd_op     = 2'd2;
    op.ram        = '0;
    op.addr       = '0;
    op.reg_offset = '0;
    op.reg_value  = '0;
    op.visible    = 0;
    play(op);
    manager.note_commit();
  endfunction
  // A pool rule whose match set is not live, so that the rule set keeps
  // the generator's overlap
  function automatic lkp_rule_t fresh_rule();
    bit        taken[string];
    lkp_rule_t rule;

    foreach (live[id]) taken[match_key(live[id])] = 1;
    do rule = pool[$urandom%pool.size()]; while (taken.exists(match_key(rule)));

    // Now and then an existing ID, which changes that rule
    if ($urandom % 4 != 0) begin
      do rule.id = 12'(1 + $urandom % 4095); while (live.exists(rule.id));
    end
    if ($urandom % 100 < random_prio) rule.prio = 16'($urandom % 60000);
    rule.action = 16'($urandom);
    return rule;
  endfunction

  function automatic void random_change(int index);
    lkp_op_t          ops    [$];
    lkp_rule_t        added  [$];
    bit        [11:0] removed[$];
    int               ids    [$];
    string            where;

    if ($urandom % 10 == 0) begin
      bit        family = 1'($urandom);
      bit [15:0] action = 16'($urandom);

      manager.set_default(family, action, ops);
      apply($sformatf("change %0d, default of family %0d", index, family), ops, added, removed,
            family, action);
      return;
    end

    if ($urandom % 8 == 0) foreign_commit();
    foreach (live[id]) ids.push_back(id);
    repeat (1 + (($urandom % 3 == 0) ? $urandom % 4 : 0)) begin
      if ($urandom % 100 < ((live.num() >= GEN_RULES) ? 60 : 40) && ids.size() > 0) begin
        int pick = $urandom % ids.size();

        removed.push_back(ids[pick]);
        ids.delete(pick);
      end else begin
        added.push_back(fresh_rule());
      end
    end

    // A removed ID that is also added is a changed rule
    foreach (added[i]) begin
      foreach (removed[r]) begin
        if (removed[r] == added[i].id) begin
          removed.delete(r);
          break;
        end
      end
    end

    manager.change(added, removed, ops);
    if (manager.refused) begin
      refusals++;
      if (ops.size() != 0) fail($sformatf("change %0d: refused with %0d ops", index, ops.size()));
      return;
    end
    if (manager.failed) begin
      fail($sformatf("change %0d: the manager failed: %s", index, manager.failure));
      return;
    end
    where = $sformatf("change %0d, %0d added, %0d removed", index, added.size(), removed.size());
    apply(where, ops, added, removed, -1, 0);
  endfunction

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    lkp_op_t            ops       [ $];
    lkp_rule_t          rules     [ $];
    bit          [11:0] none      [ $];
    lkp_rule_t          none_rules[ $];
    int unsigned        load_ops;
    int unsigned        words     [32];

    if (!$value$plusargs("CHANGES=%d", changes)) changes = 300;
    if (!$value$plusargs("KEYS=%d", keys)) keys = 16;
    if (!$value$plusargs("LOAD_KEYS=%d", load_keys)) load_keys = 2000;
    if (!$value$plusargs("RULE_SEED=%d", rule_seed)) rule_seed = 1;
    if (!$value$plusargs("LOAD_RULES=%d", load_rules)) load_rules = GEN_RULES;
    if (!$value$plusargs("CHUNK=%d", chunk)) chunk = GEN_RULES;
    if (!$value$plusargs("RANDOM_PRIO=%d", random_prio)) random_prio = 25;

    build.vrfs         = 16;
    build.trie_levels  = 11;
    build.result_depth = 24576;
    build.acl_levels   = 8;
    build.buckets      = 1024;
    foreach (build.trie_depth[k]) build.trie_depth[k] = 0;
    foreach (ACL_DEPTHS[k]) build.acl_depth[k] = ACL_DEPTHS[k];
    manager = new(build);
    model   = new();

    // Default load, whole or in chunks with default changes and other
    // sources' commits between them
    generate_rules(rule_seed, rules);
    while (rules.size() > load_rules) void'(rules.pop_back());
    for (int first = 0; first < rules.size(); first += chunk) begin
      automatic lkp_rule_t part[$];

      for (int i = first; i < first + chunk && i < rules.size(); i++) part.push_back(rules[i]);
      ops.delete();
      manager.change(part, none, ops);
      load_ops += ops.size();
      if (manager.failed || manager.refused)
        fail($sformatf("default load: the manager failed: %s", manager.failure));
      apply($sformatf("default load from rule %0d", first), ops, part, none, -1, 0);
      if (chunk < rules.size()) begin
        foreign_commit();
        ops.delete();
        manager.set_default(first % 2, 16'($urandom), ops);
        apply("default load, default action", ops, none_rules, none, first % 2,
              ops[0].reg_value[15:0]);
      end
    end
    check_view("default load", active_bank, launched, load_keys);
    manager.usage(words);
    $display("default load: %0d ops, %0d buckets, level words %0d %0d %0d %0d %0d %0d %0d %0d",
             load_ops, words[20], words[24], words[25], words[26], words[27], words[28], words[29],
             words[30], words[31]);

    // Random changes
    generate_rules(rule_seed + 1, pool);
    for (int i = 0; i < changes && errors == 0; i++) random_change(i);
    check_view("end", active_bank, launched, load_keys);

    manager.usage(words);
    $display("peak after %0d changes: %0d buckets, level words %0d %0d %0d %0d %0d %0d %0d %0d",
             changes, words[20], words[24], words[25], words[26], words[27], words[28], words[29],
             words[30], words[31]);
    manager.usage_now(words);
    $display("in use at the end: %0d buckets, level words %0d %0d %0d %0d %0d %0d %0d %0d",
             words[20], words[24], words[25], words[26], words[27], words[28], words[29],
             words[30], words[31]);
    $display("%0d lookups checked, %0d commands, %0d live rules, %0d changes refused", checked,
             launched, live.num(), refusals);
    if (checked == 0) fail("no lookup was checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
