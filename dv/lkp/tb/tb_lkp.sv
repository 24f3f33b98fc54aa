// ============================================================================
// tb_lkp.sv : lookup block top-level testbench and tests
// ============================================================================
`include "rp_lkp_defs.vh"

`timescale 1ns / 1ps

module tb_lkp;

  import rp_lkp_types_pkg::*;
  import rp_lkp_tb_pkg::*;
  import rp_lkp_tb_mgr_pkg::*;

  // verilog_format: off
  localparam realtime HALF_PERIOD    = 1.3ns;
  localparam real     CLOCK_HZ       = 384.0e6;
  localparam real     ROUTE_RATE     = 100000.0;
  localparam real     ACL_RATE       = 10000.0;
  localparam real     LOOKUP_NEEDED  = 0.814;
  localparam int      IDLE_LIMIT     = 16;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  logic         clk;
  logic         rst_n;

  logic         s_key_valid;
  logic         s_key_ready;
  logic [ 15:0] s_key_tag;
  logic         s_key_family;
  logic [  3:0] s_key_vrf;
  logic [127:0] s_key_src;
  logic [127:0] s_key_dst;
  logic [  7:0] s_key_proto;
  logic [ 15:0] s_key_sport;
  logic [ 15:0] s_key_dport;
  logic         s_key_l4_valid;
  logic [  5:0] s_key_dscp;
  logic [  7:0] s_key_flags;
  logic [  4:0] s_key_port;

  logic         m_result_valid;
  logic         m_result_ready;
  logic [ 15:0] m_result_tag;
  logic         m_result_route_hit;
  logic [  7:0] m_result_route_len;
  logic [ 15:0] m_result_route_data;
  logic         m_result_acl_hit;
  logic [ 11:0] m_result_acl_rule;
  logic [ 15:0] m_result_acl_action;
  logic         m_result_error;
  logic [  7:0] m_result_seq;

  logic         s_apb_psel;
  logic         s_apb_penable;
  logic         s_apb_pwrite;
  logic [ 11:0] s_apb_paddr;
  logic [ 31:0] s_apb_pwdata;
  logic [  3:0] s_apb_pstrb;
  logic [  2:0] s_apb_pprot;
  logic [ 31:0] s_apb_prdata;
  logic         s_apb_pready;
  logic         s_apb_pslverr;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  always @(posedge clk) cycle++;

  // Register writes as the block takes them
  always @(negedge clk) begin
    if (rst_n && s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pslverr && s_apb_pwrite &&
        image != null)
      image.write(s_apb_paddr, s_apb_pwdata, s_apb_pstrb);
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================
  rp_lkp dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_key_valid        (s_key_valid),
      .s_key_ready        (s_key_ready),
      .s_key_tag          (s_key_tag),
      .s_key_family       (s_key_family),
      .s_key_vrf          (s_key_vrf),
      .s_key_src          (s_key_src),
      .s_key_dst          (s_key_dst),
      .s_key_proto        (s_key_proto),
      .s_key_sport        (s_key_sport),
      .s_key_dport        (s_key_dport),
      .s_key_l4_valid     (s_key_l4_valid),
      .s_key_dscp         (s_key_dscp),
      .s_key_flags        (s_key_flags),
      .s_key_port         (s_key_port),
      .m_result_valid     (m_result_valid),
      .m_result_ready     (m_result_ready),
      .m_result_tag       (m_result_tag),
      .m_result_route_hit (m_result_route_hit),
      .m_result_route_len (m_result_route_len),
      .m_result_route_data(m_result_route_data),
      .m_result_acl_hit   (m_result_acl_hit),
      .m_result_acl_rule  (m_result_acl_rule),
      .m_result_acl_action(m_result_acl_action),
      .m_result_error     (m_result_error),
      .m_result_seq       (m_result_seq),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pprot        (s_apb_pprot),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr)
  );

  // ==========================================================================
  // Testbench components
  // ==========================================================================
  rp_lkp_tb_apb u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (s_apb_psel),
      .penable(s_apb_penable),
      .pwrite (s_apb_pwrite),
      .paddr  (s_apb_paddr),
      .pwdata (s_apb_pwdata),
      .pstrb  (s_apb_pstrb),
      .pprot  (s_apb_pprot),
      .prdata (s_apb_prdata),
      .pready (s_apb_pready),
      .pslverr(s_apb_pslverr)
  );

  rp_lkp_tb_keys u_keys (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_key_valid   (s_key_valid),
      .s_key_ready   (s_key_ready),
      .s_key_tag     (s_key_tag),
      .s_key_family  (s_key_family),
      .s_key_vrf     (s_key_vrf),
      .s_key_src     (s_key_src),
      .s_key_dst     (s_key_dst),
      .s_key_proto   (s_key_proto),
      .s_key_sport   (s_key_sport),
      .s_key_dport   (s_key_dport),
      .s_key_l4_valid(s_key_l4_valid),
      .s_key_dscp    (s_key_dscp),
      .s_key_flags   (s_key_flags),
      .s_key_port    (s_key_port)
  );

  rp_lkp_tb_results u_results (
      .clk                (clk),
      .rst_n              (rst_n),
      .m_result_valid     (m_result_valid),
      .m_result_ready     (m_result_ready),
      .m_result_tag       (m_result_tag),
      .m_result_route_hit (m_result_route_hit),
      .m_result_route_len (m_result_route_len),
      .m_result_route_data(m_result_route_data),
      .m_result_acl_hit   (m_result_acl_hit),
      .m_result_acl_rule  (m_result_acl_rule),
      .m_result_acl_action(m_result_acl_action),
      .m_result_error     (m_result_error),
      .m_result_seq       (m_result_seq)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================
  rp_lkp_tb_model          model;
  rp_lkp_tb_builder        builder;
  rp_lkp_tb_full           full;
  lkp_route_t              routes         [ $];
  lkp_rule_t               rules          [ $];
  bit               [15:0] acl_default    [ 2];
  bit               [31:0] stage_cache    [14];
  bit                      stage_known    [14];
  longint unsigned         watchdog_limit;
  longint unsigned         reset_release;
  int                      seed;
  bit                      stream_on;
  int unsigned             last_visible_n;

  // ==========================================================================
  // Basic steps
  // ==========================================================================
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_enter();
    @(posedge clk);
    #(0.2ns);
    rst_n = 1'b0;
  endtask

  // Leaves the new model empty, since every root is invalid after a reset
  task automatic reset_leave(int cycles = 4);
    repeat (cycles) @(posedge clk);
    inflight.delete();
    image.restart();
    cmd_pushed  = 0;
    active_bank = 0;
    u_results.restart();
    model     = new();
    reference = model;
    #(0.2ns);
    rst_n = 1'b1;
    reset_release = cycle;
  endtask

  task automatic reset_dut(int cycles = 4);
    reset_enter();
    reset_leave(cycles);
  endtask

  // Every key taken has left on m_result
  task automatic drain(int limit = 20000);
    int waited = 0;
    bit enable = u_keys.enable;
    u_keys.enable = 0;
    while ((inflight.size() != 0 || u_keys.directed_key.size() != 0 || s_key_valid) &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit)
      tb_error($sformatf("%0d results still missing after %0d cycles", inflight.size(), limit));
    u_keys.enable = enable;
  endtask

  // Every command written has left the pipeline
  task automatic wait_commands(int limit = 5000);
    logic [31:0] done;
    int waited = 0;
    do begin
      u_apb.read(`RP_LKP_REG_CMD_DONE, done);
      waited++;
    end while (done != cmd_pushed && waited < limit);
    if (done != cmd_pushed) tb_error($sformatf("CMD_DONE %0d, expected %0d", done, cmd_pushed));
  endtask

  // ==========================================================================
  // Software agent
  // ==========================================================================
  task automatic play(lkp_op_t ops[$], rp_lkp_update update);
    foreach (ops[i]) begin
      case (ops[i].kind)
        LKP_OP_STAGE: begin
          for (int w = 0; w < 14; w++) begin
            bit [31:0] word = ops[i].data[32*w+:32];
            if (!stage_known[w] || stage_cache[w] != word) begin
              u_apb.write(12'(`RP_LKP_REG_STAGE + 4 * w), word);
              stage_cache[w] = word;
              stage_known[w] = 1;
            end
          end
        end
        LKP_OP_ROOT: u_apb.write(ops[i].reg_offset, ops[i].reg_value);
        default: begin
          u_apb.write(`RP_LKP_REG_CMD, {6'h0, ops[i].cmd_op, 3'h0, ops[i].ram, ops[i].addr});
          if (ops[i].cmd_op == `RP_LKP_OP_COMMIT) active_bank = !active_bank;
          if (ops[i].visible) last_visible_n = cmd_pushed;
          if (ops[i].visible && update != null) update.apply(cmd_pushed);
        end
      endcase
    end
  endtask

  task automatic command(bit [1:0] op, int ram, int unsigned addr);
    u_apb.write(`RP_LKP_REG_CMD, {6'h0, op, 3'h0, 5'(ram), 16'(addr)});
    if (op == `RP_LKP_OP_COMMIT) active_bank = !active_bank;
  endtask

  task automatic stage_word(bit [447:0] data);
    lkp_op_t ops[$];
    ops.push_back(op_stage(data));
    play(ops, null);
  endtask

  task automatic write_word(int ram, int unsigned addr, bit [447:0] data);
    stage_word(data);
    command(`RP_LKP_OP_WRITE, ram, addr);
  endtask

  // ==========================================================================
  // Small tables
  // ==========================================================================
  function automatic void small_routes(int per_root, int vrf_count);
    routes.delete();
    for (int family = 0; family < 2; family++) begin
      for (int vrf = 0; vrf < vrf_count; vrf++) begin
        bit [127:0] anchor = rand128();
        if (($urandom % 2) == 0) begin
          lkp_route_t route;
          route.family = 1'(family);
          route.vrf    = 4'(vrf);
          route.prefix = '0;
          route.len    = 0;
          route.data   = 16'($urandom);
          routes.push_back(route);
        end
        for (int i = 0; i < per_root; i++) begin
          lkp_route_t route;
          int max_len = family ? 64 : 32;
          route.family = 1'(family);
          route.vrf = 4'(vrf);
          route.len = (($urandom % 4) == 0) ?
              rand_range(1, max_len) : (family ? 8 * rand_range(2, 8) : 4 * rand_range(2, 8));
          route.prefix = ((($urandom % 3) == 0) ? rand128() : anchor) &
              prefix_mask(1'(family), route.len);
          route.data = 16'($urandom);
          routes.push_back(route);
        end
      end
    end
  endfunction

  function automatic lkp_rule_t random_rule(bit family, bit [11:0] id);
    lkp_rule_t rule = wildcard_rule(family, id, 16'(rand_range(1, 12)), 16'($urandom));
    int width = family ? 128 : 32;
    rule.dst     = rand128() & prefix_mask(family, width);
    rule.dst_len = rand_range(12, family ? 64 : 32);
    if (routes.size() != 0 && ($urandom % 2) == 0) begin
      lkp_route_t route = routes[$urandom%routes.size()];
      if (route.family == family && route.len >= 8) begin
        rule.dst     = route.prefix;
        rule.dst_len = route.len + rand_range(0, 4);
      end
    end
    rule.dst = rule.dst & prefix_mask(family, rule.dst_len);
    if (($urandom % 3) == 0) begin
      rule.src_len = rand_range(1, width);
      rule.src     = rand128() & prefix_mask(family, rule.src_len);
    end
    case ($urandom % 4)
      0: begin
        rule.proto      = 8'd6;
        rule.proto_mask = 8'hFF;
      end
      1: begin
        rule.proto      = 8'd17;
        rule.proto_mask = 8'hFF;
      end
      default: ;
    endcase
    case ($urandom % 4)
      0: begin
        rule.dport_lo = 16'($urandom);
        rule.dport_hi = rule.dport_lo;
      end
      1: begin
        rule.dport_lo = 16'(rand_range(1000, 2000));
        rule.dport_hi = 16'(rand_range(2000, 9000));
      end
      default: ;
    endcase
    if (($urandom % 4) == 0) begin
      rule.sport_lo = 16'(rand_range(0, 1023));
      rule.sport_hi = 16'(rand_range(1024, 65535));
    end
    if (($urandom % 5) == 0) begin
      rule.dscp      = 6'($urandom);
      rule.dscp_mask = 6'h38;
    end
    if (($urandom % 5) == 0) begin
      rule.flags      = 8'h02;
      rule.flags_mask = 8'h12;
    end
    if (($urandom % 5) == 0) begin
      rule.port      = 5'($urandom);
      rule.port_mask = 5'h1C;
    end
    rule.l4_required = ($urandom % 4) == 0;
    return rule;
  endfunction

  function automatic void small_rules(int per_family);
    rules.delete();
    for (int family = 0; family < 2; family++) begin
      for (int i = 0; i < per_family; i++)
      rules.push_back(random_rule(1'(family), 12'(100 * family + i + 1)));
      rules.push_back(wildcard_rule(1'(family), 12'(100 * family + 99), 16'd500, 16'($urandom)));
    end
    acl_default[0] = 16'($urandom);
    acl_default[1] = 16'($urandom);
  endfunction

  // Rebuilds every root and both trees into fresh words, then commits
  task automatic load_tables();
    lkp_op_t ops[$];
    rp_lkp_tb_update update = new(model);
    for (int root = 0; root < 2 * VRFS; root++)
      builder.build_trie(1'(root / VRFS), 4'(root % VRFS), routes, ops);
    for (int family = 0; family < 2; family++)
      builder.build_acl(1'(family), rules, acl_default[family], ops);
    push_commit(ops);
    foreach (routes[i]) update.route_add.push_back(routes[i]);
    foreach (rules[i]) update.rule_add.push_back(rules[i]);
    update.defaults(acl_default[0], acl_default[1]);
    play(ops, update);
    aim_routes = routes;
    aim_rules  = rules;
  endtask

  // The model forgets the old tables from the commit on, because add
  // closes an older version of the same route or rule
  task automatic reload_tables();
    lkp_op_t ops[$];
    rp_lkp_tb_update update = new(model);
    for (int root = 0; root < 2 * VRFS; root++)
      builder.build_trie(1'(root / VRFS), 4'(root % VRFS), routes, ops);
    for (int family = 0; family < 2; family++)
      builder.build_acl(1'(family), rules, acl_default[family], ops);
    push_commit(ops);
    foreach (aim_routes[i]) update.route_remove.push_back(aim_routes[i]);
    foreach (aim_rules[i]) update.rule_remove.push_back(aim_rules[i].id);
    foreach (routes[i]) update.route_add.push_back(routes[i]);
    foreach (rules[i]) update.rule_add.push_back(rules[i]);
    update.defaults(acl_default[0], acl_default[1]);
    play(ops, update);
    aim_routes = routes;
    aim_rules  = rules;
  endtask

  // ==========================================================================
  // End of test
  // ==========================================================================
  function automatic void report_figure(string label, string value);
    $display("FIGURE %s: %s", label, value);
  endfunction

  task automatic finish_test(bit need_results = 1);
    u_keys.enable = 0;
    stream_on = 0;
    drain();
    wait_cycles(LATENCY + 8);
    $display("%s: cycles %0d, keys %0d, results %0d, route hits %0d, ACL hits %0d, flagged %0d",
             test_name, cycle, u_keys.accepted, u_results.results, u_results.route_hits,
             u_results.acl_hits, u_results.flagged);
    $display("%s: latency with the FIFO empty %0d to %0d cycles over %0d results, APB accesses %0d",
             test_name, u_results.latency_min, u_results.latency_max, u_results.exact_checked,
             u_apb.accesses);
    rp_lkp_cover_pkg::report();
    if (need_results && u_results.results == 0) tb_error("the test saw no result");
    if (inflight.size() != 0) tb_error($sformatf("%0d keys without a result", inflight.size()));
    if (u_results.mismatches != 0)
      $display(
          "%s: %0d mismatches, table image walk as the block %0d, as the model %0d",
          test_name,
          u_results.mismatches,
          u_results.image_with_block,
          u_results.image_with_model
      );
    if (errors != 0) begin
      $display("TEST FAILED: %0d testbench errors, %0d result mismatches", errors,
               u_results.mismatches);
      // A message rather than $error, so that Verilator still writes the
      // coverage of a failing run
      $display("ERROR: test %s failed", test_name);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  endtask

  initial begin : watchdog
    watchdog_limit = 400000;
    void'($value$plusargs("MAX_CYCLES=%d", watchdog_limit));
    wait (cycle > 0);
    while (cycle < watchdog_limit) @(posedge clk);
    $display("TEST FAILED: watchdog expired after %0d cycles", cycle);
    $display("ERROR: watchdog");
    $finish;
  end

  // ==========================================================================
  // Tests
  // ==========================================================================
  `include "tb_lkp_tests.svh"

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    for (int k = 0; k < TRIE_LEVELS; k++) trie_depths[k] = dut.TRIE_DEPTHS[32*k+:32];
    for (int k = 0; k < ACL_LEVELS; k++) acl_depths[k] = dut.ACL_DEPTHS[32*k+:32];
    result_depth = dut.RESULT_DEPTH;
    buckets      = dut.BUCKETS;
    builder      = new();
    image        = new();
    model        = new();
    reference    = model;
    foreach (stage_known[w]) stage_known[w] = 0;
    $display("test %s", test_name);
    run_test();
  end

endmodule
