// ============================================================================
// tb_lkp_tests.svh : lookup top-level tests
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================
function automatic lkp_key_t plain_key(bit family, bit [3:0] vrf, bit [127:0] dst);
  lkp_key_t key = random_key();
  key.family = family;
  key.vrf    = vrf;
  key.dst    = family ? dst : {96'h0, dst[31:0]};
  if (!family) key.src[127:32] = '0;
  return key;
endfunction

function automatic lkp_result_t error_result(bit family);
  lkp_result_t result;
  result            = '{default: '0};
  result.error      = 1'b1;
  result.acl_action = acl_default[family];
  return result;
endfunction

function automatic real per_second(longint unsigned count, longint unsigned cycles);
  return (cycles == 0) ? 0.0 : real'(count) * CLOCK_HZ / real'(cycles);
endfunction

task automatic set_route_root(bit family, bit [3:0] vrf, bit node_valid, int unsigned node,
                              bit default_valid, bit [15:0] default_data);
  int unsigned root = route_root(family, vrf);
  u_apb.write(12'(`RP_LKP_REG_RT_NODE + 4 * root), {15'h0, node_valid, 16'(node)});
  u_apb.write(12'(`RP_LKP_REG_RT_DEFAULT + 4 * root), {15'h0, default_valid, default_data});
endtask

task automatic set_acl_root(bit family, bit node_valid, int unsigned node, bit [15:0] action);
  u_apb.write(12'(`RP_LKP_REG_ACL_NODE + 4 * family), {15'h0, node_valid, 16'(node)});
  u_apb.write(12'(`RP_LKP_REG_ACL_DEFAULT + 4 * family), {16'h0, action});
  acl_default[family] = action;
endtask

task automatic expect_register(bit [11:0] offset, bit [31:0] value, string what);
  u_apb.expect_read(offset, value, what);
endtask

// Keys at every cycle from now on
task automatic start_keys(int rate = 100);
  u_keys.rate_percent = rate;
  u_keys.enable = 1;
endtask

// A stream of READ commands that keeps the queue full
longint unsigned stream_count;

task automatic command_stream();
  stream_count = 0;
  while (stream_on) begin
    int ram;
    case ($urandom % 4)
      0: ram = $urandom % TRIE_LEVELS;
      1: ram = RAM_RESULT;
      2: ram = RAM_SLOT0 + $urandom % 4;
      default: ram = RAM_ACL0 + $urandom % ACL_LEVELS;
    endcase
    command(`RP_LKP_OP_READ, ram, $urandom % ram_depth(ram));
    stream_count++;
  end
endtask

// ============================================================================
// Smoke and rates
// ============================================================================
task automatic test_smoke();
  reset_dut();
  small_routes(6, 4);
  small_rules(8);
  load_tables();
  start_keys(80);
  u_keys.gap_percent = 5;
  u_keys.gap_max = 6;
  wait_cycles(3000);
  finish_test();
endtask

task automatic test_full_rate();
  longint unsigned start_keys_count, start_cycle, keys, cycles, low;
  reset_dut();
  small_routes(6, 4);
  small_rules(8);
  load_tables();
  wait_commands();
  start_keys(100);
  wait_cycles(100);
  start_keys_count = u_keys.accepted;
  start_cycle = cycle;
  low = u_keys.ready_low;
  wait_cycles(5000);
  keys = u_keys.accepted - start_keys_count;
  cycles = cycle - start_cycle;
  u_keys.enable = 0;
  drain();
  report_figure("full-rate lookups", $sformatf(
                "%0d keys in %0d cycles, %.4f per cycle", keys, cycles, real'(keys) / real'(cycles)
                ));
  report_figure("full-rate latency", $sformatf(
                "%0d to %0d cycles from acceptance over %0d results",
                u_results.latency_min,
                u_results.latency_max,
                u_results.exact_checked
                ));
  if (keys != cycles) tb_error($sformatf("%0d keys in %0d cycles at full rate", keys, cycles));
  if (u_keys.ready_low != low) tb_error("s_key_ready low with no command pending");
  if (u_results.latency_min != LATENCY || u_results.latency_max != LATENCY)
    tb_error(
        $sformatf(
        "latency %0d to %0d, expected %0d", u_results.latency_min, u_results.latency_max, LATENCY));
  finish_test();
endtask

task automatic test_cmd_pending();
  longint unsigned start_keys_count, start_cycle, start_waits, keys, cycles, commands;
  real rate;
  reset_dut();
  small_routes(6, 4);
  small_rules(8);
  load_tables();
  wait_commands();
  start_keys(100);
  stream_on = 1;
  fork
    command_stream();
  join_none
  wait_cycles(200);
  start_keys_count = u_keys.accepted;
  start_cycle = cycle;
  start_waits = u_apb.wait_cycles;
  commands = stream_count;
  wait_cycles(16 * 300);
  keys = u_keys.accepted - start_keys_count;
  cycles = cycle - start_cycle;
  commands = stream_count - commands;
  stream_on = 0;
  wait_cycles(100);
  u_keys.enable = 0;
  drain();
  wait_commands();
  rate = real'(keys) / real'(cycles);
  report_figure("lookups with commands pending", $sformatf(
                "%0d keys in %0d cycles, %.4f per cycle (%.2f of 16 slots), %0d commands",
                keys,
                cycles,
                rate,
                16.0 * rate,
                commands
                ));
  if (rate < 15.0 / 16.0 - 0.001) tb_error($sformatf("lookup rate %.4f below 15 of 16", rate));
  if (rate < LOOKUP_NEEDED) tb_error($sformatf("lookup rate %.4f below %.3f", rate, LOOKUP_NEEDED));
  if (commands < cycles / 16 - 2)
    tb_error($sformatf("only %0d commands launched in %0d cycles", commands, cycles));
  if (rp_lkp_cover_pkg::count("cp_forced_bubble") == 0) tb_error("no forced command slot");
  if (rp_lkp_cover_pkg::count("cp_queue_full") == 0) tb_error("the command queue never filled");
  finish_test();
endtask

// ============================================================================
// Commit under traffic and backpressure
// ============================================================================
function automatic void churn_tables();
  int count = routes.size() / 3;
  lkp_route_t fresh[$];
  small_routes(2, 4);
  fresh  = routes;
  routes = aim_routes;
  repeat (count) routes.delete($urandom % routes.size());
  foreach (fresh[i]) routes.push_back(fresh[i]);
  rules = aim_rules;
  for (int i = 0; i < rules.size(); i++) begin
    if (($urandom % 3) == 0 && rules[i].id % 100 != 99)
      rules[i] = random_rule(rules[i].family, rules[i].id);
  end
  acl_default[$urandom%2] = 16'($urandom);
endfunction

task automatic test_commit_traffic();
  int commits = 0;
  reset_dut();
  small_routes(6, 4);
  small_rules(8);
  load_tables();
  start_keys(100);
  for (int round = 0; round < 6; round++) begin
    wait_cycles(rand_range(50, 400));
    churn_tables();
    reload_tables();
    commits++;
  end
  wait_cycles(300);
  report_figure("commits under traffic", $sformatf(
                "%0d commits, %0d results checked", commits, u_results.results));
  finish_test();
endtask

task automatic test_backpressure();
  reset_dut();
  small_routes(6, 4);
  small_rules(8);
  load_tables();
  start_keys(100);

  // Random ready
  u_results.mode = u_results.READY_RANDOM;
  u_results.ready_percent = 40;
  wait_cycles(3000);

  // Long holds that fill the FIFO
  u_results.mode = u_results.READY_HOLDS;
  u_results.hold_min = 80;
  u_results.hold_max = 300;
  u_results.open_min = 1;
  u_results.open_max = 30;
  wait_cycles(6000);

  // A commit while the FIFO is full and every credit is out
  u_results.mode = u_results.READY_HOLDS;
  u_results.hold_min = 1 << 20;
  u_results.hold_max = 1 << 20;
  wait_cycles(300);
  churn_tables();
  reload_tables();
  wait_cycles(200);
  u_results.mode = u_results.READY_ALWAYS;
  wait_cycles(500);
  if (rp_lkp_cover_pkg::count("cp_credits_out") == 0) tb_error("the result credits never ran out");
  if (rp_lkp_cover_pkg::count("cp_commit_fifo_full") == 0) tb_error("no commit with the FIFO full");
  finish_test();
endtask

// ============================================================================
// Structure errors
// ============================================================================
longint unsigned errors_counted;

task automatic error_case(string what, lkp_key_t key, bit side, bit [1:0] kind, bit [3:0] level,
                          bit [15:0] address, bit check_address = 1);
  logic [31:0] info, tag, count;
  bit [31:0] expected;
  bit [15:0] sent_tag;
  wait_commands();
  u_apb.read(`RP_LKP_REG_ERRORS, count);
  u_keys.push_expect(key, error_result(key.family));
  drain();
  sent_tag = u_results.last_key.tag;
  u_apb.read(`RP_LKP_REG_ERR_INFO, info);
  u_apb.read(`RP_LKP_REG_ERR_TAG, tag);
  expected = {address, 8'h0, level, kind, side, 1'b1};
  if ((info & (check_address ? 32'hFFFF_FFFF : 32'h0000_FFFF)) != expected)
    tb_error($sformatf("%s: ERR_INFO %h, expected %h", what, info, expected));
  if (tag != {16'h0, sent_tag})
    tb_error($sformatf("%s: ERR_TAG %h, expected %h", what, tag, sent_tag));
  u_apb.expect_read(`RP_LKP_REG_ERRORS, count + 1, {what, ": ERRORS"});
  u_apb.write(`RP_LKP_REG_ERR_INFO, $urandom);
  u_apb.expect_read(`RP_LKP_REG_ERR_INFO, 32'h0, {what, ": ERR_INFO after clear"});
  errors_counted++;
  $display("error case %s: ERR_INFO %h ERR_TAG %h", what, info, tag);
endtask

task automatic fresh_roots();
  reset_dut();
  set_acl_root(1'b0, 1'b0, 0, 16'($urandom));
  set_acl_root(1'b1, 1'b0, 0, 16'($urandom));
endtask

task automatic test_errors();
  bit [127:0] dst;
  bit [65:0] walk;
  bit [5:0] c;
  lkp_key_t key;
  errors_counted = 0;

  // Route root past level 0
  fresh_roots();
  set_route_root(1'b0, 4'd3, 1'b1, trie_depth(0), 1'b0, 0);
  command(`RP_LKP_OP_COMMIT, 0, 0);
  error_case("route root past level 0", plain_key(1'b0, 4'd3, rand128()), 1'b0, 2'd0, 4'd0,
             16'(trie_depth(0)));

  // Child past level 1
  fresh_roots();
  dst = rand128();
  c   = dst[31:26];
  write_word(0, 5, trie_node_word(0, 16'(trie_depth(1)), '0, 64'(1) << c));
  set_route_root(1'b0, 4'd1, 1'b1, 5, 1'b0, 0);
  command(`RP_LKP_OP_COMMIT, 0, 0);
  error_case("child past level 1", plain_key(1'b0, 4'd1, dst), 1'b0, 2'd0, 4'd1, 16'(trie_depth(1
             )));

  // Child past level 6 on an IPv6 walk
  fresh_roots();
  dst  = rand128();
  walk = dst[127:62];
  for (int k = 0; k < 6; k++) begin
    c = walk[65-6*k-:6];
    write_word(k, 9, trie_node_word(
               0,
               (k == 5) ? 16'(trie_depth(
                   6
               ) - 1) : 16'd9,
               '0,
               (64'(1) << c) | ((k == 5) ? 64'h1 << (c == 0 ? 1 : 0) : 64'h0)
               ));
  end
  set_route_root(1'b1, 4'd2, 1'b1, 9, 1'b0, 0);
  command(`RP_LKP_OP_COMMIT, 0, 0);
  c = walk[65-30-:6];
  error_case("child past level 6", plain_key(1'b1, 4'd2, dst), 1'b0, 2'd0, 4'd6, 16'(trie_depth(6
             ) - 1 + (c != 0 ? 1 : 0)));

  // Result past the result RAM
  fresh_roots();
  dst = rand128();
  c   = dst[31:26];
  write_word(0, 6, trie_node_word(16'(result_depth), 0, 126'(1) << (62 + c), '0));
  set_route_root(1'b0, 4'd0, 1'b1, 6, 1'b0, 0);
  command(`RP_LKP_OP_COMMIT, 0, 0);
  error_case("result past its RAM", plain_key(1'b0, 4'd0, dst), 1'b0, 2'd0, 4'hF,
             16'(result_depth));

  // Result address above 16 bits
  fresh_roots();
  write_word(0, 6, trie_node_word(16'hFFFF, 0, 126'h3, '0));
  set_route_root(1'b0, 4'd0, 1'b1, 6, 1'b0, 0);
  command(`RP_LKP_OP_COMMIT, 0, 0);
  error_case("result address above 16 bits", plain_key(
             1'b0, 4'd0, {96'h0, 32'h8000_0000 | 32'($urandom)}), 1'b0, 2'd0, 4'hF, 16'h0);

  // Child at the IPv4 last level
  fresh_roots();
  dst  = rand128();
  walk = {dst[31:0], 34'h0};
  for (int k = 0; k <= V4_LAST; k++) begin
    c = walk[65-6*k-:6];
    write_word(k, 11, trie_node_word(0, 16'd11, '0, 64'(1) << c));
  end
  set_route_root(1'b0, 4'd5, 1'b1, 11, 1'b0, 0);
  command(`RP_LKP_OP_COMMIT, 0, 0);
  error_case("child at the IPv4 last level", plain_key(1'b0, 4'd5, dst), 1'b0, 2'd1, 4'(V4_LAST),
             16'd11);

  // Child at the IPv6 last level
  fresh_roots();
  dst  = rand128();
  walk = dst[127:62];
  for (int k = 0; k <= V6_LAST; k++) begin
    c = walk[65-6*k-:6];
    write_word(k, 12, trie_node_word(0, 16'd12, '0, 64'(1) << c));
  end
  set_route_root(1'b1, 4'd6, 1'b1, 12, 1'b0, 0);
  command(`RP_LKP_OP_COMMIT, 0, 0);
  error_case("child at the IPv6 last level", plain_key(1'b1, 4'd6, dst), 1'b0, 2'd1, 4'(V6_LAST),
             16'd12);

  // ACL root past level 0
  fresh_roots();
  set_acl_root(1'b0, 1'b1, acl_depth(0), 16'($urandom));
  command(`RP_LKP_OP_COMMIT, 0, 0);
  error_case("ACL root past level 0", plain_key(1'b0, 4'd0, rand128()), 1'b1, 2'd0, 4'd0,
             16'(acl_depth(0)));

  // ACL child past level 1, cut on the family bit
  fresh_roots();
  write_word(RAM_ACL0, 3, acl_node_word(`RP_LKP_KIND_CUT, 16'(acl_depth(1) - 1), 9'd316, 3'd1));
  set_acl_root(1'b1, 1'b1, 3, 16'($urandom));
  command(`RP_LKP_OP_COMMIT, 0, 0);
  error_case("ACL child past level 1", plain_key(1'b1, 4'd0, rand128()), 1'b1, 2'd0, 4'd1,
             16'(acl_depth(1)));

  // Bucket past the slot RAMs
  fresh_roots();
  write_word(RAM_ACL0, 4, acl_node_word(`RP_LKP_KIND_BUCKET, 16'(buckets), 0, 0));
  set_acl_root(1'b0, 1'b1, 4, 16'($urandom));
  command(`RP_LKP_OP_COMMIT, 0, 0);
  error_case("bucket past the slot RAMs", plain_key(1'b0, 4'd0, rand128()), 1'b1, 2'd0, 4'hF,
             16'(buckets));

  // Node kind 3
  fresh_roots();
  write_word(RAM_ACL0, 7, acl_node_word(2'd3, 16'd1, 9'd5, 3'd2));
  set_acl_root(1'b0, 1'b1, 7, 16'($urandom));
  command(`RP_LKP_OP_COMMIT, 0, 0);
  error_case("ACL node kind 3", plain_key(1'b0, 4'd0, rand128()), 1'b1, 2'd2, 4'd0, 16'd7);

  // Cut widths 0 and 7, one level down
  for (int width = 0; width <= 7; width += 7) begin
    fresh_roots();
    write_word(RAM_ACL0, 8, acl_node_word(`RP_LKP_KIND_CUT, 16'd30, 9'd316, 3'd1));
    write_word(RAM_ACL0 + 1, 30, acl_node_word(`RP_LKP_KIND_CUT, 16'd0, 9'd0, 3'(width)));
    set_acl_root(1'b0, 1'b1, 8, 16'($urandom));
    command(`RP_LKP_OP_COMMIT, 0, 0);
    error_case($sformatf("ACL cut width %0d", width), plain_key(1'b0, 4'd0, rand128()), 1'b1, 2'd2,
               4'd1, 16'd30);
  end

  // Cut at the last ACL level
  fresh_roots();
  for (int k = 0; k < ACL_LEVELS; k++)
    write_word(RAM_ACL0 + k, 20, acl_node_word(`RP_LKP_KIND_CUT, 16'd20, 9'd316, 3'd1));
  set_acl_root(1'b0, 1'b1, 20, 16'($urandom));
  command(`RP_LKP_OP_COMMIT, 0, 0);
  error_case("cut at the last ACL level", plain_key(1'b0, 4'd0, rand128()), 1'b1, 2'd2,
             4'(ACL_LEVELS - 1), 16'd20);

  // Both walks fail, the route side is captured
  fresh_roots();
  set_route_root(1'b0, 4'd4, 1'b1, trie_depth(0) + 1, 1'b0, 0);
  set_acl_root(1'b0, 1'b1, acl_depth(0) + 2, 16'($urandom));
  command(`RP_LKP_OP_COMMIT, 0, 0);
  error_case("both walks", plain_key(1'b0, 4'd4, rand128()), 1'b0, 2'd0, 4'd0, 16'(trie_depth(0
             ) + 1));

  // The first error holds until it is cleared
  fresh_roots();
  set_route_root(1'b0, 4'd4, 1'b1, trie_depth(0) + 3, 1'b0, 0);
  set_acl_root(1'b1, 1'b1, acl_depth(0) + 4, 16'($urandom));
  command(`RP_LKP_OP_COMMIT, 0, 0);
  begin
    logic [31:0] info;
    lkp_key_t first = plain_key(1'b0, 4'd4, rand128());
    wait_commands();
    u_keys.push_expect(first, error_result(1'b0));
    u_keys.push_expect(plain_key(1'b1, 4'd0, rand128()), error_result(1'b1));
    drain();
    u_apb.read(`RP_LKP_REG_ERR_INFO, info);
    if (info != {16'(trie_depth(0) + 3), 8'h0, 4'd0, 2'd0, 1'b0, 1'b1})
      tb_error($sformatf("second error replaced the first: ERR_INFO %h", info));
    u_apb.expect_read(`RP_LKP_REG_ERRORS, 2, "ERRORS after two errors");
    u_apb.expect_read(`RP_LKP_REG_RT_MISSES, 2, "ROUTE_MISSES after two errors");
    u_apb.write(`RP_LKP_REG_ERR_INFO, 0);
    u_keys.push_expect(plain_key(1'b1, 4'd0, rand128()), error_result(1'b1));
    drain();
    u_apb.expect_read(`RP_LKP_REG_ERR_INFO, {16'(acl_depth(0) + 4), 8'h0, 4'd0, 2'd0, 1'b1, 1'b1},
                      "capture after a clear");
  end

  report_figure("structure error cases", $sformatf("%0d", errors_counted));
  finish_test();
endtask

// ============================================================================
// Register bus errors
// ============================================================================
task automatic test_pslverr();
  logic [31:0] value, status;
  bit [11:0] unmapped[$] = '{
      12'h014,
      12'h03C,
      12'h078,
      12'h07C,
      12'h0B8,
      12'h0BC,
      12'h210,
      12'h2FC,
      12'h318,
      12'h31C,
      12'h328,
      12'h400,
      12'hFFC
  };
  bit [11:0] read_only[$];
  int cases = 0;
  read_only.push_back(`RP_LKP_REG_ID);
  read_only.push_back(`RP_LKP_REG_BUILD);
  read_only.push_back(`RP_LKP_REG_STATUS);
  read_only.push_back(`RP_LKP_REG_CMD_DONE);
  read_only.push_back(`RP_LKP_REG_RDATA);
  read_only.push_back(`RP_LKP_REG_RDATA + 12'd52);
  read_only.push_back(`RP_LKP_REG_ERR_TAG);
  reset_dut();

  // Unmapped offsets
  foreach (unmapped[i]) begin
    u_apb.expect_error(1'b0, unmapped[i] | 12'($urandom % 4), 0, "unmapped read");
    u_apb.expect_error(1'b1, unmapped[i], $urandom, "unmapped write");
    cases += 2;
  end

  // Read-only registers keep their value
  foreach (read_only[i]) begin
    logic [31:0] earlier;
    u_apb.read(read_only[i], earlier);
    u_apb.expect_error(1'b1, read_only[i], ~earlier, "read-only write");
    u_apb.expect_read(read_only[i], earlier, "read-only register after a refused write");
    cases++;
  end

  // Refused commands queue nothing
  begin
    bit [31:0] bad[$];
    bad.push_back({6'h0, 2'd3, 3'h0, 5'd0, 16'd0});
    bad.push_back({6'h0, 2'd3, 3'h0, 5'd16, 16'd5});
    for (int ram = 0; ram < 32; ram++) begin
      if (ram_depth(ram) == 0) begin
        bad.push_back({6'h0, `RP_LKP_OP_WRITE, 3'h0, 5'(ram), 16'd0});
        bad.push_back({6'h0, `RP_LKP_OP_READ, 3'h0, 5'(ram), 16'd0});
      end else begin
        bad.push_back({6'h0, `RP_LKP_OP_WRITE, 3'h0, 5'(ram), 16'(ram_depth(ram))});
        bad.push_back({6'h0, `RP_LKP_OP_READ, 3'h0, 5'(ram), 16'hFFFF});
      end
    end
    foreach (bad[i]) begin
      u_apb.expect_error(1'b1, `RP_LKP_REG_CMD, bad[i], $sformatf("command %h", bad[i]));
      cases++;
    end
    wait_cycles(LATENCY + 4);
    u_apb.expect_read(`RP_LKP_REG_CMD_DONE, 0, "CMD_DONE after refused commands");
    u_apb.expect_read(`RP_LKP_REG_COMMANDS, 0, "COMMANDS after refused commands");
    u_apb.expect_read(`RP_LKP_REG_STATUS, 0, "STATUS after refused commands");
  end

  // A COMMIT ignores its RAM and address
  u_apb.write(`RP_LKP_REG_CMD, {6'h0, `RP_LKP_OP_COMMIT, 3'h0, 5'd31, 16'hFFFF});
  active_bank = !active_bank;
  wait_commands();
  u_apb.expect_read(`RP_LKP_REG_STATUS, 32'h0000_0101, "STATUS after one commit");

  // A command written to a full queue waits with no error
  start_keys(100);
  wait_cycles(20);
  begin
    int most = 0;
    for (int i = 0; i < 3 * QUEUE_DEPTH; i++) begin
      logic [31:0] rdata;
      bit err;
      int waits;
      u_apb.access(1'b1, `RP_LKP_REG_CMD, {6'h0, `RP_LKP_OP_READ, 3'h0, 5'(RAM_RESULT), 16'(i)},
                   4'hF, rdata, err, waits);
      if (err) tb_error("command to a full queue ended with PSLVERR");
      if (waits > most) most = waits;
      if (i == QUEUE_DEPTH - 1) begin
        u_apb.read(`RP_LKP_REG_STATUS, status);
        if (status[7:4] == 0) tb_error("STATUS shows an empty queue while keys hold it");
      end
    end
    report_figure("longest wait of a command on a full queue", $sformatf("%0d cycles", most));
    if (most < 2) tb_error("no command waited for a free queue entry");
  end
  u_keys.enable = 0;
  drain();
  wait_commands();

  // An access whose setup phase falls in reset
  begin
    logic [31:0] earlier;
    logic [31:0] rdata;
    bit err;
    int waits;
    earlier = $urandom;
    u_apb.write(`RP_LKP_REG_STAGE + 12'd8, earlier);
    stage_known[2] = 0;
    @(posedge clk);
    #(0.2ns);
    rst_n = 1'b0;
    wait_cycles(3);

    // The edge that ends the setup phase samples rst_n low, and the access
    // phase is the first cycle after reset
    fork
      begin
        @(posedge clk);
        #(0.2ns);
        rst_n = 1'b1;
      end
    join_none
    u_apb.access(1'b1, `RP_LKP_REG_STAGE + 12'd8, ~earlier, 4'hF, rdata, err, waits);
    if (!err) tb_error("access set up in reset ended without PSLVERR");
    u_apb.expect_read(`RP_LKP_REG_STAGE + 12'd8, earlier, "STAGE2 after an access set up in reset");
    inflight.delete();
    cmd_pushed  = 0;
    active_bank = 0;
    u_results.restart();
    model     = new();
    reference = model;
    cases++;
  end

  report_figure("PSLVERR cases", $sformatf("%0d", cases));
  finish_test(0);
endtask

// ============================================================================
// Register read-back
// ============================================================================
task automatic read_word(int ram, int unsigned addr, output bit [447:0] word);
  logic [31:0] value;
  command(`RP_LKP_OP_READ, ram, addr);
  wait_commands();
  for (int w = 0; w < 14; w++) begin
    u_apb.read(12'(`RP_LKP_REG_RDATA + 4 * w), value);
    word[32*w+:32] = value;
  end
endtask


task automatic test_registers();
  logic [31:0] value;
  bit [447:0] data, back;
  int rams[$] = '{0, 5, 10, RAM_RESULT, RAM_SLOT0, RAM_SLOT0 + 3, RAM_ACL0, RAM_ACL0 + 7};
  reset_dut();

  // Identity and build
  expect_register(`RP_LKP_REG_ID, `RP_LKP_ID_VALUE, "ID");
  expect_register(
      `RP_LKP_REG_BUILD, {
      4'h0, 4'(QUEUE_DEPTH), 8'(FIFO_DEPTH), 8'(LATENCY), 4'(ACL_LEVELS), 4'(TRIE_LEVELS)},
      "BUILD");
  expect_register(`RP_LKP_REG_STATUS, 0, "STATUS after reset");
  expect_register(`RP_LKP_REG_CMD, 0, "CMD read");

  // Staging buffer with byte strobes
  for (int w = 0; w < 14; w++) begin
    logic [31:0] first = $urandom, second = $urandom, rdata;
    bit [3:0] strobe = 4'($urandom);
    bit err;
    int waits;
    u_apb.write(12'(`RP_LKP_REG_STAGE + 4 * w), first);
    u_apb.access(1'b1, 12'(`RP_LKP_REG_STAGE + 4 * w), second, strobe, rdata, err, waits);
    for (int b = 0; b < 4; b++) if (strobe[b]) first[8*b+:8] = second[8*b+:8];
    expect_register(12'(`RP_LKP_REG_STAGE + 4 * w), first, $sformatf("STAGE%0d", w));
    stage_known[w] = 0;
  end

  // Roots in the standby bank, and the copy at a commit
  for (int root = 0; root < 2 * VRFS; root++) begin
    logic [31:0] node = $urandom, def = $urandom;
    u_apb.write(12'(`RP_LKP_REG_RT_NODE + 4 * root), node);
    u_apb.write(12'(`RP_LKP_REG_RT_DEFAULT + 4 * root), def);
    expect_register(12'(`RP_LKP_REG_RT_NODE + 4 * root), node & 32'h1_FFFF, $sformatf(
                    "RT_NODE[%0d]", root));
    expect_register(12'(`RP_LKP_REG_RT_DEFAULT + 4 * root), def & 32'h1_FFFF, $sformatf(
                    "RT_DEF[%0d]", root));
  end
  for (int family = 0; family < 2; family++) begin
    logic [31:0] node = $urandom, def = $urandom;
    u_apb.write(12'(`RP_LKP_REG_ACL_NODE + 4 * family), node & 32'hFFFE_FFFF);
    u_apb.write(12'(`RP_LKP_REG_ACL_DEFAULT + 4 * family), def);
    expect_register(12'(`RP_LKP_REG_ACL_NODE + 4 * family), node & 32'h0_FFFF, $sformatf(
                    "ACL_NODE[%0d]", family));
    expect_register(12'(`RP_LKP_REG_ACL_DEFAULT + 4 * family), def & 32'hFFFF, $sformatf(
                    "ACL_DEF[%0d]", family));
  end
  u_apb.read(`RP_LKP_REG_RT_NODE + 12'd8, value);
  command(`RP_LKP_OP_COMMIT, 0, 0);
  wait_commands();
  expect_register(`RP_LKP_REG_RT_NODE + 12'd8, value, "RT_NODE[2] after the commit copy");
  expect_register(`RP_LKP_REG_STATUS, 32'h0000_0101, "STATUS after a commit");

  // Every root invalid in the active bank again
  for (int root = 0; root < 2 * VRFS; root++)
    set_route_root(1'(root / VRFS), 4'(root % VRFS), 0, 0, 0, 0);
  for (int family = 0; family < 2; family++) set_acl_root(1'(family), 0, 0, 0);
  command(`RP_LKP_OP_COMMIT, 0, 0);
  wait_commands();

  // Read data of every RAM kind, zero-extended
  foreach (rams[i]) begin
    bit [447:0] mask = '0;
    for (int b = 0; b < ram_width(rams[i]); b++) mask[b] = 1'b1;
    data = {rand128(), rand128(), rand128(), 64'($urandom) << 32 | 64'($urandom)};
    write_word(rams[i], ram_depth(rams[i]) - 1, data);
    read_word(rams[i], ram_depth(rams[i]) - 1, back);
    if (back != (data & mask))
      tb_error($sformatf("RAM %0d read back %h, expected %h", rams[i], back, data & mask));
  end

  // Counters
  begin
    longint unsigned keys, misses, hits;
    logic [31:0] launched;
    for (int i = 0; i < 40; i++) u_keys.push_key(random_key());
    drain();
    wait_cycles(8);
    keys   = u_keys.accepted;
    misses = u_results.results - u_results.route_hits;
    hits   = u_results.acl_hits;
    expect_register(`RP_LKP_REG_LOOKUPS, 32'(keys), "LOOKUPS");
    expect_register(`RP_LKP_REG_RT_MISSES, 32'(misses), "ROUTE_MISSES");
    expect_register(`RP_LKP_REG_ACL_HITS, 32'(hits), "ACL_HITS");
    expect_register(`RP_LKP_REG_ERRORS, 0, "ERRORS");
    expect_register(`RP_LKP_REG_COMMANDS, cmd_pushed, "COMMANDS");
    expect_register(`RP_LKP_REG_COMMITS, 2, "COMMITS");
    expect_register(`RP_LKP_REG_CMD_DONE, cmd_pushed, "CMD_DONE");
    expect_register(`RP_LKP_REG_STATUS, {16'h0, 8'(cmd_pushed), 8'h00}, "STATUS after commands");
    for (int offset = `RP_LKP_REG_LOOKUPS; offset <= `RP_LKP_REG_COMMITS; offset += 4) begin
      logic [31:0] rdata;
      bit err;
      int waits;
      u_apb.access(1'b1, 12'(offset), $urandom, 4'($urandom), rdata, err, waits);
      if (err) tb_error($sformatf("counter clear at %h ended with PSLVERR", offset));
      expect_register(12'(offset), 0, $sformatf("counter %h after a clear", offset));
    end
  end
  finish_test();
endtask

// ============================================================================
// Resets
// ============================================================================
// Called in reset. A key waits through the reset, and an APB read starts
// in the first cycle after it.
task automatic check_after_reset(string what);
  longint unsigned cover_before = rp_lkp_cover_pkg::count("cp_reset_apb_first");
  u_keys.enable = 0;
  @(posedge clk);
  #(0.5ns);
  if (!s_key_valid) u_keys.push_key(random_key());
  reset_leave(4);
  u_apb.expect_read(`RP_LKP_REG_ID, `RP_LKP_ID_VALUE, {what, ": first access after reset"});
  if (inflight.size() == 0 || inflight[0].accepted != reset_release)
    tb_error($sformatf(
             "%s: no key taken in the first cycle after reset (cycle %0d, first key %0d)",
             what,
             reset_release,
             inflight.size() ? inflight[0].accepted : 0
             ));
  wait_cycles(2);
  if (rp_lkp_cover_pkg::count("cp_reset_apb_first") == cover_before)
    tb_error({what, ": APB setup phase not in the first cycle after reset"});
  drain();
  expect_register(`RP_LKP_REG_STATUS, 0, {what, ": STATUS after reset"});
  expect_register(`RP_LKP_REG_CMD_DONE, 0, {what, ": CMD_DONE after reset"});
  expect_register(`RP_LKP_REG_COMMANDS, 0, {what, ": COMMANDS after reset"});
  expect_register(`RP_LKP_REG_ERR_INFO, 0, {what, ": ERR_INFO after reset"});
  for (int root = 0; root < 2 * VRFS; root += 7)
    expect_register(12'(`RP_LKP_REG_RT_NODE + 4 * root), 0, {what, ": RT_NODE after reset"});
  expect_register(`RP_LKP_REG_ACL_DEFAULT, 0, {what, ": ACL_DEF after reset"});
endtask

task automatic test_reset_alone();
  logic [31:0] stage;
  reset_dut();
  small_routes(4, 2);
  small_rules(6);
  load_tables();
  start_keys(100);
  wait_cycles(400);
  u_keys.enable = 0;
  drain();
  u_apb.read(`RP_LKP_REG_STAGE + 12'd4, stage);
  reset_enter();
  check_after_reset("reset alone");
  expect_register(`RP_LKP_REG_STAGE + 12'd4, stage, "STAGE1 kept through reset");

  // Every lookup misses until the tables are written again
  u_results.clear_stats();
  for (int i = 0; i < 50; i++) u_keys.push_key(random_key());
  drain();
  if (u_results.route_hits != 0 || u_results.acl_hits != 0) tb_error("hit after reset");
  load_tables();
  start_keys(100);
  wait_cycles(400);
  finish_test();
endtask

task automatic test_reset_traffic();
  reset_dut();
  small_routes(4, 2);
  small_rules(6);
  load_tables();
  start_keys(100);
  u_results.mode = u_results.READY_RANDOM;
  u_results.ready_percent = 60;
  wait_cycles(rand_range(300, 900));
  reset_enter();
  check_after_reset("reset in traffic");
  if (rp_lkp_cover_pkg::count("cp_reset_in_flight") == 0) tb_error("reset with nothing in flight");
  load_tables();
  start_keys(100);
  wait_cycles(600);
  finish_test();
endtask

task automatic test_reset_command();
  reset_dut();
  small_routes(4, 2);
  small_rules(6);
  load_tables();
  start_keys(100);
  stream_on = 1;
  fork
    command_stream();
  join_none
  wait_cycles(rand_range(200, 400));

  // The open CMD write is cut by the reset
  stream_on = 0;
  reset_enter();
  u_apb.abort = 1;
  wait_cycles(2);
  u_apb.abort = 0;
  check_after_reset("reset in a command");
  if (rp_lkp_cover_pkg::count("cp_reset_commands_pending") == 0)
    tb_error("reset with no command pending");
  expect_register(`RP_LKP_REG_STATUS, 0, "queue after reset in a command");
  load_tables();
  start_keys(100);
  wait_cycles(600);
  finish_test();
endtask

// Resets of one cycle while keys enter every cycle, each with lookups in
// the pipeline. The tables are loaded and committed again after each.
task automatic test_reset_one_cycle();
  longint unsigned in_flight_before;
  reset_dut();
  for (int i = 0; i < 6; i++) begin
    small_routes(4, 2);
    small_rules(6);
    load_tables();
    start_keys(100);
    u_results.mode = u_results.READY_RANDOM;
    u_results.ready_percent = 60;
    wait_cycles(rand_range(100, 400));
    in_flight_before = rp_lkp_cover_pkg::count("cp_reset_in_flight");
    reset_enter();
    reset_leave(1);
    if (rp_lkp_cover_pkg::count("cp_reset_in_flight") == in_flight_before)
      tb_error($sformatf("reset %0d with nothing in flight", i));
    u_keys.enable = 0;
    drain();
  end
  load_tables();
  start_keys(100);
  wait_cycles(600);
  finish_test();
endtask

task automatic test_random_init();
  reset_dut(8);
  small_routes(6, 4);
  small_rules(8);
  load_tables();
  start_keys(90);
  u_results.mode = u_results.READY_RANDOM;
  u_results.ready_percent = 80;
  wait_cycles(2000);
  finish_test();
endtask

// ============================================================================
// Idle
// ============================================================================
task automatic test_idle();
  longint unsigned drained, last_enable, done_cycle;
  logic [31:0] done;
  reset_dut();
  small_routes(6, 4);
  small_rules(8);
  load_tables();
  start_keys(100);
  stream_on = 1;
  fork
    command_stream();
  join_none
  wait_cycles(500);
  stream_on = 0;
  wait_cycles(40);
  wait_commands();

  // Keys last
  wait_cycles(200);
  u_keys.enable = 0;
  drain();
  drained = u_keys.last_accept + LATENCY;
  wait_cycles(LATENCY + 4 * IDLE_LIMIT);
  last_enable = ram_last_any();
  report_figure("RAM wrappers watched", $sformatf(
                "route walk %0d, ACL walk %0d, rule compare %0d",
                ram_instances[0],
                ram_instances[1],
                ram_instances[2]
                ));
  report_figure("last RAM enable after the last key drained", $sformatf(
                "%0d cycles (limit %0d)", longint'(last_enable) - longint'(drained), IDLE_LIMIT));
  if (ram_instances[0] == 0 || ram_instances[1] == 0 || ram_instances[2] == 0)
    tb_error("a unit has no RAM wrapper to watch");
  if (ram_enables[0] == 0 || ram_enables[1] == 0 || ram_enables[2] == 0)
    tb_error("a unit never enabled a RAM");
  if (last_enable > drained + IDLE_LIMIT)
    tb_error(
        $sformatf(
        "RAM %s enabled %0d cycles after the pipeline drained", ram_last_path, last_enable - drained
        ));

  // A command last, drained no later than the cycle before CMD_DONE counts it
  command(`RP_LKP_OP_READ, RAM_SLOT0 + 2, 17);
  do begin
    u_apb.read(`RP_LKP_REG_CMD_DONE, done);
  end while (done != cmd_pushed);
  done_cycle = u_apb.last_done;
  wait_cycles(LATENCY + 4 * IDLE_LIMIT);
  last_enable = ram_last_any();
  report_figure("last RAM enable after a READ drained", $sformatf(
                "%0d cycles or fewer (limit %0d)",
                longint'(last_enable) - longint'(done_cycle - 1),
                IDLE_LIMIT
                ));
  if (last_enable > done_cycle - 1 + IDLE_LIMIT)
    tb_error($sformatf(
             "RAM %s enabled %0d cycles after the READ drained",
             ram_last_path,
             last_enable - done_cycle + 1
             ));
  finish_test();
endtask

// ============================================================================
// Wide rules, defaults, idle and ties
// ============================================================================
// One rule in 64 buckets changes with one commit
task automatic test_l1_many_buckets();
  lkp_rule_t wide, wide_new, narrow[$];
  longint unsigned old_seen = 0, new_seen = 0;
  int unsigned commit_n;
  int unsigned base;
  reset_dut();
  small_routes(4, 2);
  wide = wildcard_rule(1'b0, 12'd7, 16'd100, 16'hA1A1);
  for (int v = 0; v < 64; v += 5) begin
    lkp_rule_t rule = wildcard_rule(1'b0, 12'(200 + v), 16'd10, 16'(16'h5000 + v));
    rule.dst = {96'h0, 6'(v), 26'h0};
    rule.dst_len = 6;
    rule.proto = 8'd6;
    rule.proto_mask = 8'hFF;
    narrow.push_back(rule);
  end

  // Level 0 cuts IPv4 destination bits 31:26, and each leaf holds the wide
  // rule in slot 0, one narrow rule in slot 1 and slots 2 and 3 free
  begin
    lkp_op_t ops[$];
    rp_lkp_tb_update update = new(model);
    for (int root = 0; root < 2 * VRFS; root++)
    builder.build_trie(1'(root / VRFS), 4'(root % VRFS), routes, ops);
    base = builder.alloc(RAM_SLOT0, 64);
    for (int v = 0; v < 64; v++) begin
      push_write(ops, RAM_SLOT0, base + v, slot_word(wide, 2'b11));
      push_write(ops, RAM_SLOT0 + 1, base + v, (v % 5 == 0) ? slot_word(narrow[v/5], 2'b11) : '0);
      push_write(ops, RAM_SLOT0 + 2, base + v, '0);
      push_write(ops, RAM_SLOT0 + 3, base + v, '0);
      push_write(ops, RAM_ACL0 + 1, v, acl_node_word(`RP_LKP_KIND_BUCKET, 16'(base + v), 0, 0));
    end
    push_write(ops, RAM_ACL0, 0, acl_node_word(`RP_LKP_KIND_CUT, 0, 9'(60 + 26), 3'd6));
    ops.push_back(op_root(`RP_LKP_REG_ACL_NODE, {15'h0, 1'b1, 16'h0}));
    ops.push_back(op_root(`RP_LKP_REG_ACL_DEFAULT, 32'h0000_D0D0));
    ops.push_back(op_root(`RP_LKP_REG_ACL_NODE + 12'd4, 0));
    ops.push_back(op_root(`RP_LKP_REG_ACL_DEFAULT + 12'd4, 32'h0000_D1D1));
    push_commit(ops);
    foreach (routes[i]) update.route_add.push_back(routes[i]);
    update.rule_add.push_back(wide);
    foreach (narrow[i]) update.rule_add.push_back(narrow[i]);
    update.defaults(16'hD0D0, 16'hD1D1);
    play(ops, update);
    aim_routes = routes;
    aim_rules  = update.rule_add;
  end
  u_keys.family_mode = 1;
  start_keys(100);
  wait_cycles(300);

  // Staged copy in slot 3 for the standby bank, old copy kept for the active
  // bank only, then the commit and the follow-up writes
  wide_new = wide;
  wide_new.action = 16'hB2B2;
  wide_new.prio = 16'd5;
  begin
    lkp_op_t ops[$];
    rp_lkp_tb_update update = new(model);
    bit [1:0] standby = active_bank ? 2'b01 : 2'b10;
    ops.push_back(op_stage(slot_word(wide_new, standby)));
    for (int v = 0; v < 64; v++)
    ops.push_back(op_cmd(`RP_LKP_OP_WRITE, 5'(RAM_SLOT0 + 3), 16'(base + v)));
    ops.push_back(op_stage(slot_word(wide, ~standby)));
    for (int v = 0; v < 64; v++)
    ops.push_back(op_cmd(`RP_LKP_OP_WRITE, 5'(RAM_SLOT0), 16'(base + v)));
    push_commit(ops);
    ops.push_back(op_stage(slot_word(wide_new, 2'b11)));
    for (int v = 0; v < 64; v++)
    ops.push_back(op_cmd(`RP_LKP_OP_WRITE, 5'(RAM_SLOT0 + 3), 16'(base + v)));
    ops.push_back(op_stage('0));
    for (int v = 0; v < 64; v++)
    ops.push_back(op_cmd(`RP_LKP_OP_WRITE, 5'(RAM_SLOT0), 16'(base + v)));
    update.rule_remove.push_back(wide.id);
    update.rule_add.push_back(wide_new);
    u_results.record = 1;
    play(ops, update);
    commit_n  = update.visible_n;
    aim_rules = {wide_new, narrow};
  end
  wait_cycles(400);
  u_keys.enable = 0;
  drain();

  // Results that name the wide rule carry the action of one version only
  foreach (u_results.recorded[i]) begin
    lkp_result_t result = u_results.recorded[i];
    int unsigned n = u_results.recorded_n[i];
    if (result.acl_hit && result.acl_rule == wide.id) begin
      if (n < commit_n) begin
        old_seen++;
        if (result.acl_action != wide.action)
          tb_error($sformatf("mixed result before the commit: %h", result.acl_action));
      end else begin
        new_seen++;
        if (result.acl_action != wide_new.action)
          tb_error($sformatf("mixed result after the commit: %h", result.acl_action));
      end
    end
  end
  report_figure("L1 wide rule results", $sformatf(
                "%0d before the commit, %0d after, in 64 buckets", old_seen, new_seen));
  if (old_seen == 0 || new_seen == 0)
    tb_error("the wide rule was not seen on both sides of the commit");
  if (rp_lkp_cover_pkg::count("cp_slot_one_bank") == 0) tb_error("no slot live in one bank only");
  finish_test();
endtask

// A default action change shows only at the commit
task automatic test_l3_default_commit();
  int unsigned load_n;
  longint unsigned old_seen = 0, new_seen = 0;
  int unsigned commit_n;
  longint unsigned write_cycle, commit_cycle;
  bit [15:0] old_action, new_action;
  reset_dut();
  small_routes(4, 2);
  rules.delete();
  acl_default[0] = 16'h1111;
  acl_default[1] = 16'h2222;
  load_tables();
  load_n = last_visible_n;
  old_action = acl_default[0];
  new_action = 16'hDE17;
  u_keys.family_mode = 1;
  u_results.record = 1;
  start_keys(100);
  wait_cycles(200);

  // Standby write, a long wait under traffic, then the commit
  u_apb.write(`RP_LKP_REG_ACL_DEFAULT, {16'h0, new_action});
  write_cycle = cycle;
  wait_cycles(1500);
  begin
    lkp_op_t ops[$];
    rp_lkp_tb_update update = new(model);
    push_commit(ops);
    update.defaults(new_action, acl_default[1]);
    play(ops, update);
    commit_n = update.visible_n;
    commit_cycle = cycle;
  end
  wait_cycles(600);
  u_keys.enable = 0;
  drain();
  foreach (u_results.recorded[i]) begin
    if (u_results.recorded[i].acl_hit || u_results.recorded_n[i] < load_n) continue;
    if (u_results.recorded_n[i] < commit_n) begin
      if (u_results.recorded_accept[i] > write_cycle) old_seen++;
      if (u_results.recorded[i].acl_action != old_action) tb_error("new default before the commit");
    end else begin
      new_seen++;
      if (u_results.recorded[i].acl_action != new_action) tb_error("old default after the commit");
    end
  end
  report_figure("L3 default action", $sformatf(
                {
                  "%0d results with the old default after the register write (%0d cycles before",
                  " the commit), %0d with the new"
                },
                old_seen,
                commit_cycle - write_cycle,
                new_seen
                ));
  if (old_seen == 0 || new_seen == 0)
    tb_error("default action not seen on both sides of the commit");
  finish_test();
endtask

// A lookup reads RAMs until near the end of the pipeline, so idle is
// counted from the draining
task automatic test_l4_idle_drain();
  lkp_route_t route;
  lkp_key_t   key;
  longint unsigned accepted, last_enable;
  reset_dut();
  routes.delete();
  route.family = 1'b1;
  route.vrf = 4'd9;
  route.prefix = rand128() & prefix_mask(1'b1, 64);
  route.len = 64;
  route.data = 16'hC0DE;
  routes.push_back(route);
  small_rules(3);
  load_tables();
  wait_commands();
  wait_cycles(LATENCY + 20);
  key = plain_key(1'b1, 4'd9, route.prefix | 128'(64'($urandom)));
  u_keys.push_key(key);
  drain();
  accepted = u_keys.last_accept;
  wait_cycles(LATENCY + 4 * IDLE_LIMIT);
  last_enable = ram_last_any();
  report_figure("L4 last RAM enable after a lone key", $sformatf(
                {
                  "%0d cycles after acceptance, pipeline drained at %0d, idle limit %0d after",
                  " draining"
                },
                last_enable - accepted,
                LATENCY,
                IDLE_LIMIT
                ));
  if (!u_results.last_result.route_hit || u_results.last_result.route_len != 64)
    tb_error("the lone key missed its /64");
  if (last_enable != accepted + 2 + 3 * TRIE_LEVELS)
    tb_error($sformatf(
             "last RAM enable at +%0d, expected the route result read at +%0d",
             last_enable - accepted,
             2 + 3 * TRIE_LEVELS
             ));
  if (last_enable <= accepted + IDLE_LIMIT) tb_error("no RAM read past 16 cycles of the key");
  if (last_enable > accepted + LATENCY + IDLE_LIMIT) tb_error("RAM enabled past the idle limit");
  finish_test();
endtask

// Ties go to the lower rule ID wherever the rules sit
task automatic test_l5_priority_ties();
  lkp_rule_t tied[4];
  longint unsigned wins[4];
  int unsigned base;
  int orders[6][4] = '{
      '{0, 1, 2, 3},
      '{3, 2, 1, 0},
      '{1, 3, 0, 2},
      '{2, 0, 3, 1},
      '{3, 1, 2, 0},
      '{1, 0, 3, 2}
  };
  reset_dut();
  routes.delete();
  for (int r = 0; r < 4; r++) begin
    tied[r] = wildcard_rule(1'b1, 12'(40 - 7 * r), 16'd33, 16'(16'hE000 + r));
    if (r >= 2) begin
      tied[r].proto = 8'd17;
      tied[r].proto_mask = 8'hFF;
    end
    wins[r] = 0;
  end

  // Eight buckets under a cut on IPv6 destination bits 127:125, holding the
  // four tied rules in six slot orders
  begin
    lkp_op_t ops[$];
    rp_lkp_tb_update update = new(model);
    base = builder.alloc(RAM_SLOT0, 8);
    for (int b = 0; b < 8; b++) begin
      for (int s = 0; s < 4; s++)
      push_write(ops, RAM_SLOT0 + s, base + b, slot_word(tied[orders[b%6][s]], 2'b11));
      push_write(ops, RAM_ACL0 + 1, 100 + b, acl_node_word(`RP_LKP_KIND_BUCKET, 16'(base + b), 0, 0
                 ));
    end
    push_write(ops, RAM_ACL0, 9, acl_node_word(`RP_LKP_KIND_CUT, 16'd100, 9'(60 + 125), 3'd3));
    ops.push_back(op_root(`RP_LKP_REG_ACL_NODE + 12'd4, {15'h0, 1'b1, 16'd9}));
    ops.push_back(op_root(`RP_LKP_REG_ACL_DEFAULT + 12'd4, 32'h0000_0F0F));
    push_commit(ops);
    for (int r = 0; r < 4; r++) update.rule_add.push_back(tied[r]);
    update.defaults(16'h0, 16'h0F0F);
    acl_default[1] = 16'h0F0F;
    play(ops, update);
    aim_rules = update.rule_add;
    aim_routes.delete();
  end
  u_keys.family_mode = 2;
  u_results.record   = 1;
  start_keys(100);
  wait_cycles(2000);
  u_keys.enable = 0;
  drain();
  foreach (u_results.recorded[i])
    for (int r = 0; r < 4; r++)
      if (u_results.recorded[i].acl_hit && u_results.recorded[i].acl_rule == tied[r].id) wins[r]++;
  report_figure("L5 tie winners", $sformatf(
                "rule %0d: %0d, rule %0d: %0d, rule %0d: %0d, rule %0d: %0d",
                tied[0].id,
                wins[0],
                tied[1].id,
                wins[1],
                tied[2].id,
                wins[2],
                tied[3].id,
                wins[3]
                ));
  if (wins[0] != 0 || wins[2] != 0) tb_error("a tied rule with a higher ID won");
  if (wins[1] == 0 || wins[3] == 0) tb_error("a tie case was not reached");
  finish_test();
endtask

// ============================================================================
// Tables from the managers
// ============================================================================
lkp_route_t loaded_routes[$];
lkp_rule_t loaded_rules[$];
lkp_route_t removed_routes[$];
lkp_rule_t removed_rules[$];
longint unsigned change_cycles[2];
longint unsigned change_count[2];
longint unsigned change_commands[2];

task automatic use_managers();
  full = new(default_build());
  reference = full;
  loaded_routes.delete();
  loaded_rules.delete();
  removed_routes.delete();
  removed_rules.delete();
  change_cycles = '{0, 0};
  change_count = '{0, 0};
  change_commands = '{0, 0};
endtask

// Plays one change and checks that it holds exactly one switching op
task automatic play_change(lkp_op_t ops[$], rp_lkp_update update, int side);
  int visible = 0;
  longint unsigned start = cycle;
  int unsigned commands = cmd_pushed;
  foreach (ops[i]) visible += ops[i].visible;
  if (ops.size() == 0) return;
  if (visible != 1)
    tb_error($sformatf("a change of %0d ops holds %0d switching ops", ops.size(), visible));
  play(ops, update);
  change_cycles[side] += cycle - start;
  change_count[side]++;
  change_commands[side] += cmd_pushed - commands;
endtask

task automatic route_add(lkp_route_t route);
  lkp_op_t ops[$];
  rp_lkp_tb_full_update update = new(full.model);
  full.trie.add(route, ops);
  update.route_add.push_back(route);
  if (ops.size() != 0) loaded_routes.push_back(route);
  play_change(ops, update, 0);
endtask

task automatic route_remove(int index);
  lkp_op_t ops[$];
  rp_lkp_tb_full_update update = new(full.model);
  lkp_route_t route = loaded_routes[index];
  full.trie.remove(route, ops);
  update.route_remove.push_back(route);
  loaded_routes.delete(index);
  removed_routes.push_back(route);
  play_change(ops, update, 0);
endtask

task automatic acl_update(lkp_rule_t added[$], bit [11:0] removed[$]);
  lkp_op_t ops[$];
  rp_lkp_tb_full_update update = new(full.model);

  // Route changes commit too, and each commit flips the bank the ACL
  // manager stages into
  full.acl.set_active(active_bank);
  full.acl.change(added, removed, ops);
  update.rule_add = added;
  update.rule_remove = removed;
  play_change(ops, update, 1);
  if (full.acl.failed) tb_error($sformatf("ACL manager: %s", full.acl.failure));
endtask

task automatic acl_set_default(bit family, bit [15:0] action);
  lkp_op_t ops[$];
  rp_lkp_tb_full_update update = new(full.model);
  full.acl.set_active(active_bank);
  full.acl.set_default(family, action, ops);
  update.set_default[family] = 1;
  update.default_action[family] = action;
  acl_default[family] = action;
  play_change(ops, update, 1);
endtask

// One random route change: a removal, or an add of a removed route with
// new data
task automatic random_route_change();
  if (removed_routes.size() != 0 && (loaded_routes.size() < 8 || ($urandom % 2) == 0)) begin
    int pick = $urandom % removed_routes.size();
    lkp_route_t route = removed_routes[pick];
    removed_routes.delete(pick);
    route.data = 16'($urandom);
    route_add(route);
  end else if (loaded_routes.size() != 0) begin
    route_remove($urandom % loaded_routes.size());
  end
endtask

// One random ACL change: a rule changed in place, removed or put back
task automatic random_acl_change();
  lkp_rule_t added[$];
  bit [11:0] removed[$];
  int pick;
  int kind = $urandom % 3;
  if (kind == 2 && removed_rules.size() == 0) kind = 0;
  if (kind != 2 && loaded_rules.size() == 0) kind = 2;
  case (kind)
    0: begin
      pick = $urandom % loaded_rules.size();
      removed.push_back(loaded_rules[pick].id);
      loaded_rules[pick].action = 16'($urandom);
      loaded_rules[pick].prio   = 16'(rand_range(1, 200));
      added.push_back(loaded_rules[pick]);
    end
    1: begin
      pick = $urandom % loaded_rules.size();
      removed.push_back(loaded_rules[pick].id);
      removed_rules.push_back(loaded_rules[pick]);
      loaded_rules.delete(pick);
    end
    default: begin
      pick = $urandom % removed_rules.size();
      added.push_back(removed_rules[pick]);
      loaded_rules.push_back(removed_rules[pick]);
      removed_rules.delete(pick);
    end
  endcase
  acl_update(added, removed);
  aim_rules = loaded_rules;
endtask

// Generated tables, every route_step-th route and rule_count rules
task automatic load_generated(int route_step, int rule_count, int chunk);
  lkp_route_t all_routes[$];
  lkp_rule_t all_rules[$];
  longint unsigned start = cycle;
  route_list(seed, all_routes);
  rule_list(seed, all_rules);
  for (int i = 0; i < all_routes.size(); i += route_step) route_add(all_routes[i]);
  for (int i = 0; i < rule_count && i < all_rules.size(); i += chunk) begin
    lkp_rule_t added[$];
    bit [11:0] none[$];
    for (int j = i; j < i + chunk && j < rule_count && j < all_rules.size(); j++) begin
      added.push_back(all_rules[j]);
      loaded_rules.push_back(all_rules[j]);
    end
    acl_update(added, none);
  end
  acl_set_default(1'b0, 16'($urandom));
  acl_set_default(1'b1, 16'($urandom));
  aim_routes = loaded_routes;
  aim_rules  = loaded_rules;
  report_figure("tables loaded through APB", $sformatf(
                "%0d routes, %0d rules, %0d commands in %0d cycles",
                loaded_routes.size(),
                loaded_rules.size(),
                cmd_pushed,
                cycle - start
                ));
endtask

function automatic string usage_text();
  int unsigned route_words[32], acl_words[32];
  string text = "";
  full.trie.usage(route_words);
  full.acl.usage(acl_words);
  for (int ram = 0; ram < 32; ram++) begin
    if (ram_depth(ram) == 0) continue;
    text = {
      text, $sformatf(" %0d:%0d/%0d", ram, route_words[ram] + acl_words[ram], ram_depth(ram))
    };
  end
  return text;
endfunction

// ============================================================================
// Capacity
// ============================================================================
task automatic test_capacity();
  int v4 = 0, v6 = 0, batch = 0;
  longint unsigned start;
  reset_dut();
  use_managers();
  load_generated(1, 1024, 64);
  foreach (loaded_routes[i])
    if (loaded_routes[i].family) v6++;
    else v4++;
  report_figure("capacity loaded", $sformatf(
                "%0d IPv4 and %0d IPv6 prefixes, %0d ACL rules", v4, v6, loaded_rules.size()));
  report_figure("capacity words used per RAM (RAM:peak/size)", usage_text());

  // One key inside every prefix and one in every rule
  start = cycle;
  foreach (loaded_routes[i]) begin
    bit [127:0] mask = prefix_mask(loaded_routes[i].family, loaded_routes[i].len);
    lkp_key_t key = plain_key(
        loaded_routes[i].family,
        loaded_routes[i].vrf,
        (loaded_routes[i].prefix & mask) | (rand128() & ~mask)
    );
    u_keys.push_key(key);
    if (++batch % 512 == 0) drain();
  end
  foreach (loaded_rules[i]) begin
    u_keys.push_key(key_for_rule(loaded_rules[i]));
    if (++batch % 512 == 0) drain();
  end
  drain();
  report_figure("capacity lookups", $sformatf(
                "%0d keys checked in %0d cycles, %0d route hits, %0d ACL hits",
                batch,
                cycle - start,
                u_results.route_hits,
                u_results.acl_hits
                ));
  if (v4 < 16384 || v6 < 4096 || loaded_rules.size() < 1024)
    tb_error($sformatf("capacity below 16384 IPv4, 4096 IPv6 and 1024 rules"));
  finish_test();
endtask

// ============================================================================
// Update rate
// ============================================================================
// Route and ACL changes start at the target rates while keys come every
// cycle, and each must finish before the next of its kind is due.
task automatic test_update_rate();
  int route_gap = int'(CLOCK_HZ / ROUTE_RATE);
  int acl_gap = int'(CLOCK_HZ / ACL_RATE);
  int acl_rounds = 3;
  int route_step = 8;
  int rule_count = 256;
  longint unsigned start, route_due, acl_due, late = 0, keys_start, elapsed, window;
  real route_rate, acl_rate, key_rate;
  void'($value$plusargs("ACL_ROUNDS=%d", acl_rounds));
  void'($value$plusargs("ROUTE_STEP=%d", route_step));
  void'($value$plusargs("RULES=%d", rule_count));
  reset_dut();
  use_managers();
  load_generated(route_step, rule_count, 64);
  change_cycles = '{0, 0};
  change_count = '{0, 0};
  change_commands = '{0, 0};
  start_keys(100);
  wait_cycles(100);

  // Route changes fall between the ACL changes, half a route gap after them
  window = longint'(acl_rounds) * acl_gap;
  start = cycle;
  keys_start = u_keys.accepted;
  route_due = start + route_gap / 2;
  acl_due = start;
  while (acl_due < start + window || route_due < start + window) begin
    if (acl_due <= route_due && acl_due < start + window) begin
      if (cycle < acl_due) wait_cycles(int'(acl_due - cycle));
      else if (cycle >= acl_due + acl_gap) late++;
      random_acl_change();
      acl_due += acl_gap;
    end else begin
      if (cycle < route_due) wait_cycles(int'(route_due - cycle));
      else if (cycle >= route_due + route_gap) late++;
      random_route_change();
      route_due += route_gap;
    end
  end
  elapsed = cycle - start;
  if (elapsed > window) late++;
  if (cycle < start + window) wait_cycles(int'(start + window - cycle));
  route_rate = per_second(change_count[0], window);
  acl_rate   = per_second(change_count[1], window);
  key_rate   = real'(u_keys.accepted - keys_start) / real'(cycle - start);
  report_figure("update busy time", $sformatf(
                "%0d of %0d cycles (%.1f %%)",
                change_cycles[0] + change_cycles[1],
                window,
                100.0 * real'(change_cycles[0] + change_cycles[1]) / real'(window)
                ));
  report_figure("route changes per second at 384 MHz", $sformatf(
                "%.0f (target %.0f), %0d changes, %.0f cycles and %.1f commands each",
                route_rate,
                ROUTE_RATE,
                change_count[0],
                real'(change_cycles[0]) / real'(change_count[0]),
                real'(change_commands[0]) / real'(change_count[0])
                ));
  report_figure("ACL changes per second at 384 MHz", $sformatf(
                "%.0f (target %.0f), %0d changes, %.0f cycles and %.1f commands each",
                acl_rate,
                ACL_RATE,
                change_count[1],
                real'(change_cycles[1]) / real'(change_count[1]),
                real'(change_commands[1]) / real'(change_count[1])
                ));
  report_figure("lookups during the changes", $sformatf(
                "%.4f per cycle over %0d cycles", key_rate, cycle - start));

  // The same mix back to back shows the headroom
  start = cycle;
  for (int group = 0; group < 2; group++) begin
    random_acl_change();
    repeat (10) random_route_change();
  end
  report_figure("changes back to back", $sformatf(
                "20 route and 2 ACL changes in %0d cycles, %.1f times the target rates",
                cycle - start,
                2.0 * acl_gap / real'(cycle - start)
                ));
  if (cycle - start > 2 * acl_gap) tb_error("the change mix back to back misses the target rates");
  if (late != 0) tb_error($sformatf("%0d changes started a whole gap late", late));
  if (route_rate < ROUTE_RATE * 0.99) tb_error("route change rate below target");
  if (acl_rate < ACL_RATE * 0.99) tb_error("ACL change rate below target");
  if (key_rate < LOOKUP_NEEDED) tb_error("lookup rate below target during changes");
  finish_test();
endtask

// APB staging overlaps the bubbles of queued commands
task automatic test_l2_queue_overlap();
  longint unsigned queue_busy = 0, apb_busy = 0, both = 0, start;
  int changes = 40;
  reset_dut();
  use_managers();
  load_generated(16, 128, 64);
  change_cycles = '{0, 0};
  change_count = '{0, 0};
  change_commands = '{0, 0};
  start_keys(100);
  wait_cycles(100);
  start = cycle;
  fork
    begin
      for (int i = 0; i < changes; i++) begin
        random_route_change();
        if (i % 10 == 9) random_acl_change();
      end
    end
    begin
      while (change_count[0] < changes) begin
        @(negedge clk);
        if (dut.u_lkp_chk.pending != 0) queue_busy++;
        if (s_apb_psel) apb_busy++;
        if (s_apb_psel && dut.u_lkp_chk.pending != 0) both++;
      end
    end
  join
  report_figure("L2 route change", $sformatf(
                "%.0f cycles and %.1f commands each (budget %0d)",
                real'(change_cycles[0]) / real'(change_count[0]),
                real'(change_commands[0]) / real'(change_count[0]),
                int'(CLOCK_HZ / ROUTE_RATE)
                ));
  report_figure("L2 ACL change", $sformatf(
                "%.0f cycles and %.1f commands each (budget %0d)",
                real'(change_cycles[1]) / real'(change_count[1]),
                real'(change_commands[1]) / real'(change_count[1]),
                int'(CLOCK_HZ / ACL_RATE)
                ));
  report_figure("L2 overlap", $sformatf(
                "APB busy %0d cycles, commands queued %0d cycles, both %0d cycles, of %0d",
                apb_busy,
                queue_busy,
                both,
                cycle - start
                ));
  if (both == 0) tb_error("APB never overlapped a queued command");
  if (real'(change_cycles[0]) / real'(change_count[0]) > CLOCK_HZ / ROUTE_RATE)
    tb_error("route change slower than the target rate allows");
  if (change_count[1] != 0 &&
      real'(change_cycles[1]) / real'(change_count[1]) > CLOCK_HZ / ACL_RATE)
    tb_error("ACL change slower than the target rate allows");
  finish_test();
endtask

// ============================================================================
// Random
// ============================================================================
task automatic test_random();
  int rounds = 150;
  void'($value$plusargs("ROUNDS=%d", rounds));
  reset_dut();
  use_managers();
  load_generated(24, 128, 32);
  change_count = '{0, 0};
  start_keys(rand_range(50, 100));
  u_keys.gap_percent = rand_range(0, 20);
  u_keys.gap_max = rand_range(1, 30);
  for (int round = 0; round < rounds; round++) begin
    case ($urandom % 8)
      0: u_results.mode = u_results.READY_ALWAYS;
      1, 2: begin
        u_results.mode = u_results.READY_RANDOM;
        u_results.ready_percent = rand_range(20, 95);
      end
      3: begin
        u_results.mode = u_results.READY_HOLDS;
        u_results.hold_min = 20;
        u_results.hold_max = 200;
      end
      default: ;
    endcase
    u_keys.rate_percent = rand_range(30, 100);
    case ($urandom % 10)
      0: random_acl_change();
      1: acl_set_default(1'($urandom), 16'($urandom));
      2: wait_cycles(rand_range(10, 500));
      default: random_route_change();
    endcase
    aim_routes = loaded_routes;
  end
  wait_cycles(200);
  report_figure(
      "random changes", $sformatf(
      "%0d route, %0d ACL, %0d results checked", change_count[0], change_count[1], u_results.results
      ));
  finish_test();
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_test();
  case (test_name)
    "smoke":            test_smoke();
    "full_rate":        test_full_rate();
    "cmd_pending":      test_cmd_pending();
    "commit_traffic":   test_commit_traffic();
    "backpressure":     test_backpressure();
    "errors":           test_errors();
    "pslverr":          test_pslverr();
    "registers":        test_registers();
    "reset_alone":      test_reset_alone();
    "reset_traffic":    test_reset_traffic();
    "reset_command":    test_reset_command();
    "reset_one_cycle":  test_reset_one_cycle();
    "random_init":      test_random_init();
    "idle":             test_idle();
    "l1_many_buckets":  test_l1_many_buckets();
    "l3_default":       test_l3_default_commit();
    "l4_idle_drain":    test_l4_idle_drain();
    "l5_priority_ties": test_l5_priority_ties();
    "l2_queue_overlap": test_l2_queue_overlap();
    "capacity":         test_capacity();
    "update_rate":      test_update_rate();
    "random":           test_random();
    default: begin
      tb_error($sformatf("unknown test %s", test_name));
      finish_test(0);
    end
  endcase
endtask
