// ============================================================================
// tb_rule.sv : unit testbench of the rule slot compare
// ============================================================================

`timescale 1ns / 1ps

// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module tb_rule;

  import rp_lkp_types_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // verilog_format: off
  localparam int      BUCKETS     = 64;
  localparam int      SLOTS       = 4;
  localparam int      STAGES      = 3;
  localparam int      SLOT_W      = 438;
  localparam int      KEY_W       = 317;
  localparam int      ERR_W       = 22;
  localparam int      RAM_SLOT0   = 20;
  localparam int      OP_WRITE    = 0;
  localparam int      OP_READ     = 1;
  localparam realtime HALF_PERIOD = 1.3ns;
  // verilog_format: on

  // ==========================================================================
  // Slots and expected results
  // ==========================================================================
  typedef struct {
    bit [1:0]   live;
    bit         family;
    bit         l4_required;
    bit [7:0]   src_len;
    bit [7:0]   dst_len;
    bit [127:0] src;
    bit [127:0] dst;
    bit [7:0]   proto;
    bit [7:0]   proto_mask;
    bit [15:0]  sport_lo;
    bit [15:0]  sport_hi;
    bit [15:0]  dport_lo;
    bit [15:0]  dport_hi;
    bit [5:0]   dscp;
    bit [5:0]   dscp_mask;
    bit [7:0]   flags;
    bit [7:0]   flags_mask;
    bit [4:0]   port;
    bit [4:0]   port_mask;
    bit [15:0]  prio;
    bit [11:0]  rule;
    bit [15:0]  action;
  } slot_t;

  typedef struct {
    longint         due;
    bit             cmd;
    bit             hit;
    bit [11:0]      rule;
    bit [15:0]      action;
    bit [15:0]      default_action;
    bit             error;
    bit [ERR_W-1:0] error_info;
    string          what;
  } expect_t;

  typedef struct {
    longint          due;
    bit [SLOT_W-1:0] word;
  } read_expect_t;

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic              clk;
  logic              rst_n;
  logic              s_valid;
  logic              s_cmd;
  logic [       1:0] s_op;
  logic [       4:0] s_ram;
  logic [      15:0] s_addr;
  logic [SLOT_W-1:0] s_data;
  logic [ KEY_W-1:0] s_key;
  logic              s_bank;
  logic              s_hit;
  logic [      15:0] s_bucket;
  logic [      15:0] s_default;
  logic              s_error;
  logic [ ERR_W-1:0] s_error_info;
  logic              m_valid;
  logic              m_cmd;
  logic              m_hit;
  logic [      11:0] m_rule;
  logic [      15:0] m_action;
  logic [      15:0] m_default;
  logic              m_error;
  logic [ ERR_W-1:0] m_error_info;
  logic              read_valid;
  logic [SLOT_W-1:0] read_data;

  rp_lkp_rule #(
      .BUCKETS(BUCKETS)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (s_valid),
      .s_cmd       (s_cmd),
      .s_op        (s_op),
      .s_ram       (s_ram),
      .s_addr      (s_addr),
      .s_data      (s_data),
      .s_key       (s_key),
      .s_bank      (s_bank),
      .s_hit       (s_hit),
      .s_bucket    (s_bucket),
      .s_default   (s_default),
      .s_error     (s_error),
      .s_error_info(s_error_info),
      .m_valid     (m_valid),
      .m_cmd       (m_cmd),
      .m_hit       (m_hit),
      .m_rule      (m_rule),
      .m_action    (m_action),
      .m_default   (m_default),
      .m_error     (m_error),
      .m_error_info(m_error_info),
      .read_valid  (read_valid),
      .read_data   (read_data)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // ==========================================================================
  // Word formats
  // ==========================================================================
  function automatic bit [SLOT_W-1:0] pack_slot(slot_t slot);
    bit [SLOT_W-1:0] word = '0;
    word[1:0]     = slot.live;
    word[2]       = slot.family;
    word[3]       = slot.l4_required;
    word[11:4]    = slot.src_len;
    word[19:12]   = slot.dst_len;
    word[147:20]  = slot.src;
    word[275:148] = slot.dst;
    word[283:276] = slot.proto;
    word[291:284] = slot.proto_mask;
    word[307:292] = slot.sport_lo;
    word[323:308] = slot.sport_hi;
    word[339:324] = slot.dport_lo;
    word[355:340] = slot.dport_hi;
    word[361:356] = slot.dscp;
    word[367:362] = slot.dscp_mask;
    word[375:368] = slot.flags;
    word[383:376] = slot.flags_mask;
    word[388:384] = slot.port;
    word[393:389] = slot.port_mask;
    word[409:394] = slot.prio;
    word[421:410] = slot.rule;
    word[437:422] = slot.action;
    return word;
  endfunction

  function automatic bit [KEY_W-1:0] pack_key(lkp_key_t key);
    bit [KEY_W-1:0] word = '0;
    word[4:0]     = key.port;
    word[12:5]    = key.flags;
    word[18:13]   = key.dscp;
    word[19]      = key.l4_valid;
    word[35:20]   = key.dport;
    word[51:36]   = key.sport;
    word[59:52]   = key.proto;
    word[187:60]  = key.dst;
    word[315:188] = key.src;
    word[316]     = key.family;
    return word;
  endfunction

  // ==========================================================================
  // Reference compare
  // ==========================================================================
  // Written bit by bit from the slot match table: the top bits of the
  // family's address width, with a longer length taken as the full width.
  function automatic bit prefix_ok(bit family, bit [127:0] key_addr, bit [127:0] rule_addr,
                                   int length);
    int width = family ? 128 : 32;
    int count = (length > width) ? width : length;
    for (int i = 0; i < count; i++) if (key_addr[width-1-i] != rule_addr[width-1-i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit ref_match(slot_t slot, lkp_key_t key, bit bank);
    if (!slot.live[bank]) return 1'b0;
    if (slot.family != key.family) return 1'b0;
    if (!prefix_ok(key.family, key.src, slot.src, slot.src_len)) return 1'b0;
    if (!prefix_ok(key.family, key.dst, slot.dst, slot.dst_len)) return 1'b0;
    if ((key.proto & slot.proto_mask) != (slot.proto & slot.proto_mask)) return 1'b0;
    if (key.sport < slot.sport_lo || key.sport > slot.sport_hi) return 1'b0;
    if (key.dport < slot.dport_lo || key.dport > slot.dport_hi) return 1'b0;
    if (slot.l4_required && !key.l4_valid) return 1'b0;
    if ((key.dscp & slot.dscp_mask) != (slot.dscp & slot.dscp_mask)) return 1'b0;
    if ((key.flags & slot.flags_mask) != (slot.flags & slot.flags_mask)) return 1'b0;
    if ((key.port & slot.port_mask) != (slot.port & slot.port_mask)) return 1'b0;
    return 1'b1;
  endfunction

  int ties;
  int hits;
  int misses;

  function automatic expect_t ref_lookup(slot_t slots[SLOTS], lkp_key_t key, bit bank,
                                         bit [15:0] default_action);
    expect_t result;
    int      best = -1;
    int      match_count = 0;
    bit      tie = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (!ref_match(slots[i], key, bank)) continue;
      match_count++;
      if (best >= 0 && slots[i].prio == slots[best].prio) tie = 1'b1;
      if (best < 0 || slots[i].prio < slots[best].prio ||
          (slots[i].prio == slots[best].prio && slots[i].rule < slots[best].rule))
        best = i;
    end
    result = '{default: '0, what: ""};
    result.default_action = default_action;
    if (best >= 0) begin
      result.hit    = 1'b1;
      result.rule   = slots[best].rule;
      result.action = slots[best].action;
      hits++;
      if (tie) ties++;
    end else begin
      result.action = default_action;
      misses++;
    end
    return result;
  endfunction

  // ==========================================================================
  // Stimulus generation
  // ==========================================================================
  int length_edges[] = '{0, 1, 31, 32, 33, 64, 127, 128, 129, 255};
  int length_seen [int];

  function automatic bit [127:0] random_addr();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic lkp_key_t random_key();
    lkp_key_t key;
    key.tag    = $urandom;
    key.vrf    = $urandom;
    key.family = $urandom_range(1);
    key.src    = random_addr();
    key.dst    = random_addr();
    // IPv4 keys arrive with the upper address bits cleared, but a slot must
    // ignore them whatever they hold.
    if (!key.family && $urandom_range(3) != 0) begin
      key.src[127:32] = '0;
      key.dst[127:32] = '0;
    end
    key.proto    = $urandom;
    key.sport    = pick_port();
    key.dport    = pick_port();
    key.l4_valid = $urandom_range(1);
    key.dscp     = $urandom;
    key.flags    = $urandom;
    key.port     = $urandom;
    return key;
  endfunction

  function automatic bit [15:0] pick_port();
    case ($urandom_range(
        5
    ))
      0: return 16'h0000;
      1: return 16'hFFFF;
      2: return $urandom_range(3);
      default: return $urandom;
    endcase
  endfunction

  function automatic bit [7:0] pick_length();
    if ($urandom_range(1)) return length_edges[$urandom_range(length_edges.size()-1)];
    return $urandom_range(128);
  endfunction

  // Value that shares the first bits of the key's address, then one edge bit
  // flipped now and then: the last bit inside the prefix or the first bit
  // outside it.
  function automatic bit [127:0] near_addr(bit family, bit [127:0] key_addr, int length);
    int width = family ? 128 : 32;
    int count = (length > width) ? width : length;
    bit [127:0] value = random_addr();
    for (int i = 0; i < count; i++) value[width-1-i] = key_addr[width-1-i];
    case ($urandom_range(
        7
    ))
      0: if (count > 0) value[width-count] = ~value[width-count];
      1: if (count < width) value[width-1-count] = ~key_addr[width-1-count];
      2: if (count > 0) value[width-1-$urandom_range(count-1)] ^= 1'b1;
      default: ;
    endcase
    return value;
  endfunction

  function automatic void near_masked(int bits, bit [7:0] key_value, output bit [7:0] value,
                                      output bit [7:0] mask);
    bit [7:0] all = (1 << bits) - 1;
    case ($urandom_range(
        3
    ))
      0: mask = '0;
      1: mask = all;
      default: mask = $urandom & all;
    endcase
    value = (key_value ^ ($urandom & ~mask)) & all;
    if (mask != 0 && $urandom_range(5) == 0) begin
      int position;
      do position = $urandom_range(bits - 1); while (!mask[position]);
      value[position] = ~value[position];
    end
  endfunction

  function automatic void near_range(bit [15:0] key_port, output bit [15:0] low,
                                     output bit [15:0] high);
    int span = $urandom_range(3) == 0 ? $urandom_range(65535) : $urandom_range(4);
    int value = key_port;
    case ($urandom_range(
        7
    ))
      0: begin
        low  = 16'h0000;
        high = 16'hFFFF;
      end
      1: begin
        low  = key_port;
        high = key_port;
      end
      2: begin
        low  = key_port;
        high = (value + span > 65535) ? 16'hFFFF : value + span;
      end
      3: begin
        high = key_port;
        low  = (value - span < 0) ? 16'h0000 : value - span;
      end
      4: begin
        low  = (value == 65535) ? 16'hFFFF : value + 1;
        high = (low + span > 65535) ? 16'hFFFF : low + span;
      end
      5: begin
        high = (value == 0) ? 16'h0000 : value - 1;
        low  = (high - span < 0) ? 16'h0000 : high - span;
      end
      6: begin
        low  = $urandom;
        high = $urandom;
      end
      default: begin
        low  = (value - span < 0) ? 16'h0000 : value - span;
        high = (value + span > 65535) ? 16'hFFFF : value + span;
      end
    endcase
  endfunction

  function automatic slot_t near_slot(lkp_key_t key);
    slot_t    slot;
    bit [7:0] value;
    bit [7:0] mask;
    slot.live        = $urandom_range(2) != 0 ? 2'b11 : 2'($urandom);
    slot.family      = $urandom_range(9) == 0 ? ~key.family : key.family;
    slot.l4_required = $urandom_range(3) == 0;
    slot.src_len     = pick_length();
    slot.dst_len     = pick_length();
    slot.src         = near_addr(key.family, key.src, slot.src_len);
    slot.dst         = near_addr(key.family, key.dst, slot.dst_len);
    length_seen[slot.src_len]++;
    near_masked(8, key.proto, slot.proto, slot.proto_mask);
    near_range(key.sport, slot.sport_lo, slot.sport_hi);
    near_range(key.dport, slot.dport_lo, slot.dport_hi);
    near_masked(6, key.dscp, value, mask);
    slot.dscp      = value;
    slot.dscp_mask = mask;
    near_masked(8, key.flags, slot.flags, slot.flags_mask);
    near_masked(5, key.port, value, mask);
    slot.port      = value;
    slot.port_mask = mask;
    case ($urandom_range(
        5
    ))
      0: slot.prio = 16'h0000;
      1: slot.prio = 16'hFFFF;
      default: slot.prio = $urandom_range(3);
    endcase
    case ($urandom_range(
        5
    ))
      0: slot.rule = 12'h000;
      1: slot.rule = 12'hFFF;
      default: slot.rule = $urandom_range(15);
    endcase
    slot.action = $urandom;
    return slot;
  endfunction

  // One rule ID is one rule, so copies of it in a bucket share its priority
  // and action. Their match fields may still differ.
  function automatic void same_rule(ref slot_t slots[SLOTS]);
    for (int i = 1; i < SLOTS; i++)
    for (int j = 0; j < i; j++)
    if (slots[i].rule == slots[j].rule) begin
      slots[i].prio   = slots[j].prio;
      slots[i].action = slots[j].action;
    end
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================
  longint                    cycle;
  int                        errors;
  int                        results;
  int                        reads;
  expect_t                   pending     [    $];
  read_expect_t              read_pending[    $];
  bit           [SLOT_W-1:0] shadow      [SLOTS] [BUCKETS];
  bit                        written     [SLOTS] [BUCKETS];

  always @(posedge clk) cycle <= cycle + 1;

  task automatic error(string text);
    errors++;
    $display("ERROR %0t: %s", $realtime, text);
  endtask

  task automatic idle_inputs();
    s_valid      = 1'b0;
    s_cmd        = 1'b0;
    s_op         = '0;
    s_ram        = '0;
    s_addr       = '0;
    s_data       = '0;
    s_key        = '0;
    s_bank       = 1'b0;
    s_hit        = 1'b0;
    s_bucket     = '0;
    s_default    = '0;
    s_error      = 1'b0;
    s_error_info = '0;
  endtask

  // Inputs change at the falling edge and hold for one cycle
  task automatic next_cycle();
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic bubble(int op, int ram, int addr, bit [SLOT_W-1:0] data);
    expect_t entry = '{default: '0, what: "bubble"};
    @(negedge clk);
    idle_inputs();
    s_valid = 1'b1;
    s_cmd   = 1'b1;
    s_op    = op;
    s_ram   = ram;
    s_addr  = addr;
    s_data  = data;
    entry.due = cycle + STAGES;
    entry.cmd = 1'b1;
    pending.push_back(entry);
    if (ram >= RAM_SLOT0 && ram < RAM_SLOT0 + SLOTS && addr < BUCKETS) begin
      if (op == OP_WRITE) begin
        shadow[ram-RAM_SLOT0][addr]  = data;
        written[ram-RAM_SLOT0][addr] = 1'b1;
      end else if (op == OP_READ) begin
        read_pending.push_back('{due: cycle + 1, word: shadow[ram-RAM_SLOT0][addr]});
      end
    end
  endtask

  task automatic lookup(lkp_key_t key, bit bank, bit hit, int bucket, bit [15:0] default_action,
                        bit error_in, bit [ERR_W-1:0] error_info, expect_t expected, string what);
    @(negedge clk);
    idle_inputs();
    s_valid       = 1'b1;
    s_key         = pack_key(key);
    s_bank        = bank;
    s_hit         = hit;
    s_bucket      = bucket;
    s_default     = default_action;
    s_error       = error_in;
    s_error_info  = error_info;
    expected.due  = cycle + STAGES;
    expected.what = what;
    pending.push_back(expected);
  endtask

  task automatic write_bucket(int bucket, slot_t slots[SLOTS]);
    for (int i = 0; i < SLOTS; i++) bubble(OP_WRITE, RAM_SLOT0 + i, bucket, pack_slot(slots[i]));
  endtask

  // ==========================================================================
  // Monitor
  // ==========================================================================
  always @(negedge clk) begin
    if (rst_n) begin
      while (pending.size() > 0 && pending[0].due < cycle) begin
        error($sformatf("%s result due in cycle %0d never came", pending[0].what, pending[0].due));
        void'(pending.pop_front());
      end
      if (m_valid) begin
        if (pending.size() == 0 || pending[0].due != cycle) begin
          error("result without a slot");
        end else begin
          automatic expect_t expected = pending.pop_front();
          results++;
          if (m_cmd !== expected.cmd) error($sformatf("%s: cmd %b", expected.what, m_cmd));
          else if (!expected.cmd) begin
            if (m_hit !== expected.hit || m_rule !== expected.rule ||
                m_action !== expected.action || m_default !== expected.default_action ||
                m_error !== expected.error ||
                (expected.error && m_error_info !== expected.error_info))
              error($sformatf(
                    {
                      "%s: got hit %b rule %0d action %h default %h error %b info %h, ",
                      "expected hit %b rule %0d action %h default %h error %b info %h"
                    },
                    expected.what,
                    m_hit,
                    m_rule,
                    m_action,
                    m_default,
                    m_error,
                    m_error_info,
                    expected.hit,
                    expected.rule,
                    expected.action,
                    expected.default_action,
                    expected.error,
                    expected.error_info
                    ));
          end
        end
      end
      while (read_pending.size() > 0 && read_pending[0].due < cycle) begin
        error("READ never reported");
        void'(read_pending.pop_front());
      end
      if (read_valid) begin
        if (read_pending.size() == 0 || read_pending[0].due != cycle) begin
          error("read data without a READ");
        end else begin
          automatic read_expect_t expected = read_pending.pop_front();
          reads++;
          if (read_data !== expected.word) error("READ returned a wrong word");
        end
      end
    end
  end

  // ==========================================================================
  // Cases
  // ==========================================================================
  task automatic bucket_case();
    slot_t slots[SLOTS];
    slot_t shuffled[SLOTS];
    int order[SLOTS] = '{0, 1, 2, 3};
    lkp_key_t key = random_key();
    bit bank = $urandom_range(1);
    int bucket = $urandom_range(BUCKETS - 1);
    int other = (bucket + 1 + $urandom_range(BUCKETS - 2)) % BUCKETS;
    bit [15:0] default_action = $urandom;
    expect_t expected;

    foreach (slots[i]) slots[i] = near_slot(key);
    same_rule(slots);
    write_bucket(bucket, slots);
    expected = ref_lookup(slots, key, bank, default_action);
    lookup(key, bank, 1'b1, bucket, default_action, 1'b0, '0, expected, "bucket");

    // The same rules in another order give the same result
    order.shuffle();
    foreach (shuffled[i]) shuffled[i] = slots[order[i]];
    write_bucket(other, shuffled);
    lookup(key, bank, 1'b1, other, default_action, 1'b0, '0, expected, "shuffled bucket");

    // The other bank sees its own live bits
    expected = ref_lookup(slots, key, ~bank, default_action);
    lookup(key, ~bank, 1'b1, bucket, default_action, 1'b0, '0, expected, "other bank");
    if ($urandom_range(3) == 0) next_cycle();
  endtask

  task automatic special_case();
    lkp_key_t key = random_key();
    bit [15:0] default_action = $urandom;
    expect_t expected = '{default: '0, what: ""};
    expected.default_action = default_action;
    expected.action = default_action;
    case ($urandom_range(
        5
    ))
      0: lookup(key, $urandom, 1'b0, $urandom, default_action, 1'b0, '0, expected, "no bucket");
      1: begin
        bit [ERR_W-1:0] info = $urandom;
        expected.error      = 1'b1;
        expected.error_info = info;
        lookup(key, $urandom, 1'b0, $urandom, default_action, 1'b1, info, expected, "walk error");
      end
      2: begin
        int bucket = $urandom_range(1) ? BUCKETS : $urandom_range(65535, BUCKETS);
        expected.error      = 1'b1;
        expected.error_info = {2'd0, 4'hF, 16'(bucket)};
        lookup(key, $urandom, 1'b1, bucket, default_action, 1'b0, '0, expected,
               "bucket out of range");
      end
      3: begin
        int ram = $urandom_range(SLOTS - 1);
        int addr = $urandom_range(BUCKETS - 1);
        if (written[ram][addr]) bubble(OP_READ, RAM_SLOT0 + ram, addr, {SLOT_W{1'b1}});
      end
      4: begin
        // Bubbles of other units and commits pass without a slot access
        int rams[] = '{0, 10, 16, 24, 31};
        bubble($urandom_range(2), rams[$urandom_range(rams.size()-1)], $urandom, {14{$urandom}});
      end
      default: next_cycle();
    endcase
  endtask

  task automatic apply_reset();
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    pending.delete();
    read_pending.delete();
    rst_n = 1'b1;
  endtask

  initial begin : main
    automatic int cases = 10000;
    void'($value$plusargs("CASES=%d", cases));
    cycle   = 0;
    errors  = 0;
    results = 0;
    reads   = 0;
    idle_inputs();
    apply_reset();

    // Every bucket written once, so no read meets an unwritten word
    for (int bucket = 0; bucket < BUCKETS; bucket++) begin
      slot_t slots[SLOTS];
      foreach (slots[i]) slots[i] = near_slot(random_key());
      same_rule(slots);
      write_bucket(bucket, slots);
    end

    for (int n = 0; n < cases; n++) begin
      bucket_case();
      if ($urandom_range(1)) special_case();
      // Reset under traffic, then a lookup in the first cycle after it
      if (n == cases / 2) begin
        apply_reset();
        bucket_case();
      end
    end
    repeat (STAGES + 2) next_cycle();

    $display("tb_rule: %0d results, %0d hits, %0d misses, %0d ties, %0d reads", results, hits,
             misses, ties, reads);
    foreach (length_edges[i])
    if (!length_seen.exists(length_edges[i]))
      error($sformatf("prefix length %0d never drawn", length_edges[i]));
    if (hits == 0 || misses == 0 || ties == 0 || reads == 0)
      error("hits, misses, priority ties or reads did not happen");
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $error("tb_rule failed");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
