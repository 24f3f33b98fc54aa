// ============================================================================
// rp_lkp_tb_results.sv : m_result backpressure and scoreboard
// ============================================================================
`timescale 1ns / 1ps

module rp_lkp_tb_results (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        m_result_valid,
    output logic        m_result_ready,
    input  logic [15:0] m_result_tag,
    input  logic        m_result_route_hit,
    input  logic [ 7:0] m_result_route_len,
    input  logic [15:0] m_result_route_data,
    input  logic        m_result_acl_hit,
    input  logic [11:0] m_result_acl_rule,
    input  logic [15:0] m_result_acl_action,
    input  logic        m_result_error,
    input  logic [ 7:0] m_result_seq
);

  import rp_lkp_types_pkg::*;
  import rp_lkp_tb_pkg::*;

  localparam realtime DRIVE_DELAY = 0.2ns;

  typedef enum {
    READY_ALWAYS,
    READY_RANDOM,
    READY_HOLDS
  } ready_mode_t;

  // ==========================================================================
  // Controls and statistics
  // ==========================================================================
  // verilog_format: off
  ready_mode_t     mode;
  int              ready_percent;
  int              hold_min;
  int              hold_max;
  int              open_min;
  int              open_max;
  bit              quiet;

  longint unsigned results;
  longint unsigned mismatches;
  longint unsigned route_hits;
  longint unsigned acl_hits;
  longint unsigned flagged;
  int              latency_min;
  int              latency_max;
  longint unsigned exact_checked;
  longint unsigned image_with_block;
  longint unsigned image_differs;
  bit              image_check;
  longint unsigned image_with_model;
  int unsigned     last_n;
  longint unsigned last_pop;
  longint unsigned head_first;
  bit              head_seen;
  lkp_result_t     last_result;
  lkp_key_t        last_key;
  // verilog_format: on

  // Results kept for a test that looks at them itself
  bit          record;
  lkp_result_t recorded    [$];
  lkp_key_t    recorded_key[$];
  int unsigned recorded_n  [$];
  longint unsigned recorded_accept[$];

  function automatic void defaults();
    mode          = READY_ALWAYS;
    ready_percent = 70;
    hold_min      = 60;
    hold_max      = 200;
    open_min      = 1;
    open_max      = 40;
    quiet         = 0;
    image_check   = !$test$plusargs("NO_IMAGE_CHECK");
    record        = 0;
  endfunction

  function automatic void clear_stats();
    results          = 0;
    mismatches       = 0;
    route_hits       = 0;
    acl_hits         = 0;
    flagged          = 0;
    latency_min      = 1 << 30;
    latency_max      = 0;
    exact_checked    = 0;
    image_with_block = 0;
    image_differs    = 0;
    image_with_model = 0;
  endfunction

  // After a reset the sequence restarts and nothing is in flight
  function automatic void restart();
    last_n    = 0;
    head_seen = 0;
    last_pop  = 0;
  endfunction

  // ==========================================================================
  // Backpressure
  // ==========================================================================
  initial begin
    int left;
    bit level;
    left  = 0;
    level = 1;
    defaults();
    clear_stats();
    restart();
    m_result_ready = 1'b1;
    forever begin
      @(posedge clk);
      #(DRIVE_DELAY);
      case (mode)
        READY_ALWAYS: m_result_ready = 1'b1;
        READY_RANDOM: m_result_ready = ($urandom % 100) < ready_percent;
        default: begin
          if (left <= 0) begin
            level = !level;
            left  = level ? rand_range(open_min, open_max) : rand_range(hold_min, hold_max);
          end
          left--;
          m_result_ready = level;
        end
      endcase
    end
  end

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  function automatic int unsigned resolve(bit [7:0] seq, int unsigned pushed);
    int unsigned back = (pushed - int'(seq)) & 255;
    if (back > pushed) begin
      tb_error($sformatf("sequence %0d is ahead of the %0d commands written", seq, pushed));
      return 0;
    end
    return pushed - back;
  endfunction

  function automatic string show(lkp_result_t r);
    return $sformatf(
        "tag %h route %0d/%0d/%h acl %0d/%0d/%h error %0d seq %0d",
        r.tag,
        r.route_hit,
        r.route_len,
        r.route_data,
        r.acl_hit,
        r.acl_rule,
        r.acl_action,
        r.error,
        r.seq
    );
  endfunction

  function automatic bit same_result(lkp_result_t a, lkp_result_t b);
    return a.tag == b.tag && a.route_hit == b.route_hit && a.route_len == b.route_len &&
        a.route_data == b.route_data && a.acl_hit == b.acl_hit && a.acl_rule == b.acl_rule &&
        a.acl_action == b.acl_action && a.error == b.error && a.seq == b.seq;
  endfunction

  function automatic string show_key(lkp_key_t k);
    return $sformatf(
        {
          "family %0d vrf %0d src %h dst %h proto %0d sport %0d dport %0d l4 %0d dscp %0d",
          " flags %h port %0d"
        },
        k.family,
        k.vrf,
        k.src,
        k.dst,
        k.proto,
        k.sport,
        k.dport,
        k.l4_valid,
        k.dscp,
        k.flags,
        k.port
    );
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      head_seen = 0;
    end else if (m_result_valid) begin
      if (!head_seen) begin
        head_first = cycle;
        head_seen  = 1;
      end
      if (m_result_ready) check_result();
    end
  end

  function automatic void check_result();
    inflight_t   entry;
    lkp_result_t seen;
    lkp_result_t expected;
    int unsigned n;
    int          latency;

    seen.tag        = m_result_tag;
    seen.route_hit  = m_result_route_hit;
    seen.route_len  = m_result_route_len;
    seen.route_data = m_result_route_data;
    seen.acl_hit    = m_result_acl_hit;
    seen.acl_rule   = m_result_acl_rule;
    seen.acl_action = m_result_acl_action;
    seen.error      = m_result_error;
    seen.seq        = m_result_seq;
    results++;
    head_seen = 0;

    if (inflight.size() == 0) begin
      tb_error($sformatf("result with no key in flight: %s", show(seen)));
      mismatches++;
      return;
    end
    entry = inflight.pop_front();

    // Order and latency
    if (seen.tag != entry.key.tag)
      tb_error($sformatf("result tag %h, expected %h (key order)", seen.tag, entry.key.tag));
    latency = int'(head_first - entry.accepted);
    if (latency < LATENCY)
      tb_error($sformatf(
               "tag %h valid %0d cycles after acceptance, below %0d", seen.tag, latency, LATENCY));
    if (last_pop < entry.accepted + LATENCY) begin
      exact_checked++;
      if (latency != LATENCY)
        tb_error($sformatf(
                 "tag %h valid %0d cycles after acceptance with the FIFO empty, expected %0d",
                 seen.tag,
                 latency,
                 LATENCY
                 ));
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
    end
    last_pop = cycle;

    // Update sequence
    n = resolve(seen.seq, entry.pushed);
    if (n < last_n)
      tb_error($sformatf("tag %h sequence %0d below the last result's %0d", seen.tag, n, last_n));
    if (entry.pushed > n + QUEUE_DEPTH + 1)
      tb_error($sformatf("tag %h sequence %0d with %0d commands written", seen.tag, n, entry.pushed
               ));
    last_n = n;

    // Expected result
    if (entry.has_expect) begin
      expected = entry.expected_result;
    end else if (reference == null) begin
      tb_error("no reference model");
      return;
    end else begin
      expected = reference.lookup(entry.key, n);
    end
    expected.tag = entry.key.tag;
    expected.seq = n[7:0];
    // Optional second reference, the walk of the written tables
    if (image_check && image != null) begin
      lkp_result_t walked;
      bit [21:0] info;
      bit side;
      walked = image.walk(entry.key, n, info, side);
      walked.tag = entry.key.tag;
      if (!same_result(walked, seen)) begin
        image_differs++;
        if (image_differs <= 10)
          tb_error($sformatf(
                   {
                     "table image walk differs at full sequence %0d\n  key   %s\n  seen  %s\n",
                     "  image %s"
                   },
                   n,
                   show_key(
                       entry.key
                   ),
                   show(
                       seen
                   ),
                   show(
                       walked
                   )
                   ));
      end
    end

    if (!same_result(seen, expected)) begin
      lkp_result_t walked;
      bit [21:0] info;
      bit side;
      mismatches++;
      if (image != null) begin
        walked = image.walk(entry.key, n, info, side);
        walked.tag = entry.key.tag;
        if (same_result(walked, seen)) image_with_block++;
        if (same_result(walked, expected)) image_with_model++;
        if (mismatches <= 10) $display("  table image walk gives %s", show(walked));
      end
      if (mismatches <= 10) begin
        tb_error($sformatf(
                 {
                   "result mismatch at full sequence %0d\n  key      %s\n  seen     %s\n",
                   "  expected %s"
                 },
                 n,
                 show_key(
                     entry.key
                 ),
                 show(
                     seen
                 ),
                 show(
                     expected
                 )
                 ));
      end else begin
        errors++;
      end
    end

    if (seen.route_hit) route_hits++;
    if (seen.acl_hit) acl_hits++;
    if (seen.error) flagged++;
    last_result = seen;
    last_key    = entry.key;
    if (record) begin
      recorded.push_back(seen);
      recorded_key.push_back(entry.key);
      recorded_n.push_back(n);
      recorded_accept.push_back(entry.accepted);
    end
  endfunction

endmodule
