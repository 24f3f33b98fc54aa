// ============================================================================
// rp_lkp_tb_keys.sv : s_key driver aimed at the loaded tables
// ============================================================================
`timescale 1ns / 1ps

module rp_lkp_tb_keys (
    input  logic         clk,
    input  logic         rst_n,
    output logic         s_key_valid,
    input  logic         s_key_ready,
    output logic [ 15:0] s_key_tag,
    output logic         s_key_family,
    output logic [  3:0] s_key_vrf,
    output logic [127:0] s_key_src,
    output logic [127:0] s_key_dst,
    output logic [  7:0] s_key_proto,
    output logic [ 15:0] s_key_sport,
    output logic [ 15:0] s_key_dport,
    output logic         s_key_l4_valid,
    output logic [  5:0] s_key_dscp,
    output logic [  7:0] s_key_flags,
    output logic [  4:0] s_key_port
);

  import rp_lkp_types_pkg::*;
  import rp_lkp_tb_pkg::*;

  localparam realtime DRIVE_DELAY = 0.2ns;

  // ==========================================================================
  // Controls
  // ==========================================================================
  // verilog_format: off
  bit              enable;
  int              rate_percent;
  int              gap_percent;
  int              gap_max;
  int              aim_route_percent;
  int              aim_rule_percent;
  int              family_mode;          // 0 both, 1 IPv4 only, 2 IPv6 only
  bit              dirty_upper;
  // verilog_format: on

  // Directed keys go ahead of random ones, each with an optional expected
  // result that replaces the model's
  lkp_key_t    directed_key   [$];
  bit          directed_has   [$];
  lkp_result_t directed_result[$];

  // ==========================================================================
  // Statistics
  // ==========================================================================
  // verilog_format: off
  longint unsigned accepted;
  longint unsigned offered;
  longint unsigned refused;
  longint unsigned ready_low;
  longint unsigned window_start;
  longint unsigned window_accepted;
  longint unsigned last_accept;
  // verilog_format: on

  lkp_key_t    current;
  bit          current_has;
  lkp_result_t current_result;
  bit          taken;
  int          gap;
  bit   [15:0] next_tag;

  function automatic void defaults();
    enable            = 0;
    rate_percent      = 100;
    gap_percent       = 0;
    gap_max           = 0;
    aim_route_percent = 70;
    aim_rule_percent  = 50;
    family_mode       = 0;
    dirty_upper       = 1;
  endfunction

  function automatic void clear_stats();
    accepted        = 0;
    offered         = 0;
    refused         = 0;
    ready_low       = 0;
    window_start    = cycle;
    window_accepted = 0;
  endfunction

  function automatic void push_expect(lkp_key_t key, lkp_result_t expected_result);
    directed_key.push_back(key);
    directed_has.push_back(1'b1);
    directed_result.push_back(expected_result);
  endfunction

  function automatic void push_key(lkp_key_t key);
    lkp_result_t none;
    none = '{default: '0};
    directed_key.push_back(key);
    directed_has.push_back(1'b0);
    directed_result.push_back(none);
  endfunction

  // ==========================================================================
  // Key choice
  // ==========================================================================
  function automatic lkp_key_t draw();
    lkp_key_t key = random_key();
    bit from_rule = 0;
    if (aim_rules.size() != 0 && ($urandom % 100) < aim_rule_percent) begin
      key = key_for_rule(aim_rules[$urandom%aim_rules.size()]);
      from_rule = 1;
    end
    if (aim_routes.size() != 0 && ($urandom % 100) < aim_route_percent) begin
      lkp_route_t route = aim_routes[$urandom%aim_routes.size()];
      if (!from_rule || route.family == key.family || ($urandom % 2) == 0) begin
        bit [127:0] mask = prefix_mask(route.family, route.len);
        key.family = route.family;
        key.vrf = route.vrf;
        key.dst = (route.prefix & mask) | (rand128() & ~mask);
      end
    end
    if (family_mode == 1) key.family = 1'b0;
    if (family_mode == 2) key.family = 1'b1;
    if (!key.family) begin
      key.src[127:32] = '0;
      key.dst[127:32] = '0;
    end
    return key;
  endfunction

  task automatic drive(lkp_key_t key);
    s_key_tag      = key.tag;
    s_key_family   = key.family;
    s_key_vrf      = key.vrf;
    s_key_src      = key.src;
    s_key_dst      = key.dst;
    s_key_proto    = key.proto;
    s_key_sport    = key.sport;
    s_key_dport    = key.dport;
    s_key_l4_valid = key.l4_valid;
    s_key_dscp     = key.dscp;
    s_key_flags    = key.flags;
    s_key_port     = key.port;

    // The block ignores the upper address bits of an IPv4 key
    if (!key.family && dirty_upper && ($urandom % 4) == 0) begin
      s_key_src[127:32] = 96'(rand128());
      s_key_dst[127:32] = 96'(rand128());
    end
  endtask

  // ==========================================================================
  // Drive
  // ==========================================================================
  initial begin
    defaults();
    clear_stats();
    s_key_valid = 1'b0;
    current     = random_key();
    drive(current);
    taken    = 0;
    gap      = 0;
    next_tag = '0;
    forever begin
      @(posedge clk);
      #(DRIVE_DELAY);
      if (taken || !s_key_valid) begin
        taken = 0;
        s_key_valid = 1'b0;
        if (gap > 0) gap--;
        else if (directed_key.size() != 0) begin
          current        = directed_key.pop_front();
          current_has    = directed_has.pop_front();
          current_result = directed_result.pop_front();
          s_key_valid    = 1'b1;
        end else if (enable && ($urandom % 100) < rate_percent) begin
          current     = draw();
          current_has = 0;
          s_key_valid = 1'b1;
          if (gap_max > 0 && ($urandom % 100) < gap_percent) gap = rand_range(1, gap_max);
        end
        if (s_key_valid) begin
          current.tag = next_tag;
          next_tag++;
          drive(current);
        end
      end
    end
  end

  // ==========================================================================
  // Acceptance
  // ==========================================================================
  always @(negedge clk) begin
    if (rst_n && s_key_valid) begin
      offered++;
      if (!s_key_ready) refused++;
    end
    if (rst_n && !s_key_ready) ready_low++;
    if (rst_n && s_key_valid && s_key_ready) begin
      inflight_t entry;
      entry.key             = current;
      entry.accepted        = cycle;
      entry.pushed          = cmd_pushed;
      entry.has_expect      = current_has;
      entry.expected_result = current_result;
      inflight.push_back(entry);
      accepted++;
      window_accepted++;
      last_accept = cycle;
      taken = 1;
    end
  end

endmodule
