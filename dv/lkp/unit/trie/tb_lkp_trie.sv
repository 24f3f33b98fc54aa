// ============================================================================
// tb_lkp_trie.sv : route walk unit testbench
// ============================================================================
`include "rp_lkp_defs.vh"

module tb_lkp_trie;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // verilog_format: off
  localparam int CONFIGS      = 2;
  localparam int RANDOM_SLOTS = 6000;
  localparam int MAX_ERRORS   = 20;
  localparam int NODE_W       = `RP_LKP_TNODE_W;
  localparam int WALK_W       = `RP_LKP_WALK_W;
  localparam int MAX_LEVELS   = `RP_LKP_MAX_TRIE;
  // verilog_format: on

  // The full eleven levels on macros, and three levels on flops where the
  // IPv4 walk ends at level 2
  localparam int LEVELS[CONFIGS] = '{11, 3};
  localparam int RESULT_DEPTH[CONFIGS] = '{512, 64};
  localparam bit [32*MAX_LEVELS-1:0] DEPTHS_FULL = {
    32'd128, 32'd96, 32'd128, 32'd128, 32'd128, 32'd128, 32'd100, 32'd128, 32'd128, 32'd128, 32'd64
  };
  localparam bit [32*MAX_LEVELS-1:0] DEPTHS_SHORT = {{8{32'd0}}, 32'd16, 32'd12, 32'd16};

  // ==========================================================================
  // Clock and reset
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  int checked = 0;
  bit [CONFIGS-1:0] done = '0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Slots and results
  // ==========================================================================
  typedef struct {
    bit              valid;
    bit              cmd;
    bit [1:0]        op;
    bit [4:0]        ram;
    bit [15:0]       addr;
    bit [NODE_W-1:0] data;
    bit [15:0]       tag;
    bit [7:0]        seq;
    bit              family;
    bit [127:0]      dst;
    bit              root_valid;
    bit [15:0]       root_addr;
    bit              default_valid;
    bit [15:0]       default_data;
  } slot_t;

  typedef struct {
    bit        cmd;
    bit [1:0]  op;
    bit [15:0] tag;
    bit [7:0]  seq;
    bit        hit;
    bit [7:0]  len;
    bit [15:0] data;
    bit        error;
    bit [21:0] error_info;
    int        depth;
  } result_t;

  function automatic int count_ones(bit [NODE_W-1:0] bits, int low, int count);
    int total = 0;
    for (int b = 0; b < count; b++) total += bits[low+b];
    return total;
  endfunction

  function automatic bit [NODE_W-1:0] random_bits();
    bit [NODE_W-1:0] value;
    for (int b = 0; b < NODE_W; b += 32) value[b+:32] = $urandom;
    return value;
  endfunction

  // ==========================================================================
  // Walks under test
  // ==========================================================================
  for (genvar g = 0; g < CONFIGS; g++) begin : g_config
    localparam bit [32*MAX_LEVELS-1:0] DEPTHS = (g == 0) ? DEPTHS_FULL : DEPTHS_SHORT;
    localparam int STAGES = 3 * LEVELS[g] + 2;
    localparam int V4_LAST = (LEVELS[g] - 1 < 5) ? LEVELS[g] - 1 : 5;

    logic              s_valid = 1'b0;
    logic              s_cmd;
    logic [       1:0] s_op;
    logic [       4:0] s_ram;
    logic [      15:0] s_addr;
    logic [NODE_W-1:0] s_data;
    logic [      15:0] s_tag;
    logic [       7:0] s_seq;
    logic              s_family;
    logic [     127:0] s_dst;
    logic              s_root_valid;
    logic [      15:0] s_root_addr;
    logic              s_default_valid;
    logic [      15:0] s_default_data;
    logic              m_valid;
    logic              m_cmd;
    logic [       1:0] m_op;
    logic [      15:0] m_tag;
    logic [       7:0] m_seq;
    logic              m_hit;
    logic [       7:0] m_len;
    logic [      15:0] m_data;
    logic              m_error;
    logic [      21:0] m_error_info;
    logic              read_valid;
    logic [NODE_W-1:0] read_data;

    rp_lkp_trie #(
        .TRIE_LEVELS (LEVELS[g]),
        .TRIE_DEPTHS (DEPTHS),
        .RESULT_DEPTH(RESULT_DEPTH[g])
    ) u_dut (
        .clk            (clk),
        .rst_n          (rst_n),
        .s_valid        (s_valid),
        .s_cmd          (s_cmd),
        .s_op           (s_op),
        .s_ram          (s_ram),
        .s_addr         (s_addr),
        .s_data         (s_data),
        .s_tag          (s_tag),
        .s_seq          (s_seq),
        .s_family       (s_family),
        .s_dst          (s_dst),
        .s_root_valid   (s_root_valid),
        .s_root_addr    (s_root_addr),
        .s_default_valid(s_default_valid),
        .s_default_data (s_default_data),
        .m_valid        (m_valid),
        .m_cmd          (m_cmd),
        .m_op           (m_op),
        .m_tag          (m_tag),
        .m_seq          (m_seq),
        .m_hit          (m_hit),
        .m_len          (m_len),
        .m_data         (m_data),
        .m_error        (m_error),
        .m_error_info   (m_error_info),
        .read_valid     (read_valid),
        .read_data      (read_data)
    );

    bit [NODE_W-1:0] node_image[MAX_LEVELS][int];
    bit [15:0] result_image[int];
    result_t expected[$];
    longint due[$];
    // Two READs due in one cycle report the later command
    bit [NODE_W-1:0] read_expected[longint];
    int seen_depth[MAX_LEVELS+1] = '{default: 0};
    int seen_hit = 0;
    int reads = 0;
    int seen_default = 0;
    int seen_error[3] = '{default: 0};

    function automatic int depth_of(int level);
      return (level < LEVELS[g]) ? int'(DEPTHS[32*level+:32]) : 0;
    endfunction

    // Route walk of interface section 6.1
    function automatic result_t walk(slot_t slot);
      result_t result = '{default: 0};
      bit [WALK_W-1:0] key;
      bit [NODE_W-1:0] node;
      int last;
      int addr;
      bit best_valid = 0;
      int best = 0;
      int best_len = 0;
      result.cmd = slot.cmd;
      result.op  = slot.op;
      if (slot.cmd) return result;
      result.tag = slot.tag;
      result.seq = slot.seq;
      if (slot.root_valid) begin
        key  = slot.family ? slot.dst[127-:WALK_W] : {slot.dst[31:0], 34'b0};
        last = slot.family ? LEVELS[g] - 1 : V4_LAST;
        addr = slot.root_addr;
        if (addr >= depth_of(0)) begin
          result.error = 1;
          result.error_info = {2'd0, 4'd0, 16'(addr)};
        end
        for (int k = 0; k < LEVELS[g] && !result.error; k++) begin
          int chunk = key[WALK_W-1-6*k-:6];
          int child;
          node = node_image[k].exists(addr) ? node_image[k][addr] : '0;
          result.depth = k + 1;
          for (int l = 6; l >= 1; l--) begin
            int index = (1 << l) - 2 + (chunk >> (6 - l));
            if (node[32+index]) begin
              best_valid = 1;
              best = node[15:0] + count_ones(node, 32, index);
              best_len = 6 * k + l;
              break;
            end
          end
          if (!node[158+chunk]) break;
          if (k == last) begin
            result.error = 1;
            result.error_info = {2'd1, 4'(k), 16'(addr)};
            break;
          end
          child = node[31:16] + count_ones(node, 158, chunk);
          if (child >= depth_of(k + 1)) begin
            result.error = 1;
            result.error_info = {2'd0, 4'(k + 1), 16'(child)};
            break;
          end
          addr = child;
        end
      end
      if (!result.error && best_valid) begin
        if (best >= RESULT_DEPTH[g]) begin
          result.error = 1;
          result.error_info = {2'd0, 4'd15, 16'(best)};
        end else begin
          result.hit  = 1;
          result.len  = 8'(best_len);
          result.data = result_image.exists(best) ? result_image[best] : 16'd0;
        end
      end else if (!result.error && slot.default_valid) begin
        result.hit  = 1;
        result.data = slot.default_data;
      end
      return result;
    endfunction

    // Node with the given child density in eighths
    function automatic bit [NODE_W-1:0] random_node(int level);
      bit [NODE_W-1:0] node = '0;
      int density = $urandom_range(0, 8);
      int next = depth_of(level + 1);
      for (int i = 0; i < 126; i++) node[32+i] = ($urandom_range(0, 7) == 0);
      for (int c = 0; c < 64; c++) node[158+c] = ($urandom_range(1, 8) <= density);
      node[15:0] = ($urandom_range(0, 49) == 0) ? 16'($urandom_range(65500, 65535)) :
          16'($urandom_range(0, RESULT_DEPTH[g] - 20));
      node[31:16] = ($urandom_range(0, 19) == 0) ? 16'($urandom) :
          16'($urandom_range(0, (next > 64) ? next - 64 : 0));
      return node;
    endfunction

    function automatic slot_t bubble(bit [1:0] op, bit [4:0] ram, int addr, bit [NODE_W-1:0] data);
      slot_t slot = '{default: 0};
      slot.valid = 1;
      slot.cmd   = 1;
      slot.op    = op;
      slot.ram   = ram;
      slot.addr  = 16'(addr);
      slot.data  = data;
      return slot;
    endfunction

    function automatic slot_t lookup();
      slot_t slot = '{default: 0};
      slot.valid = 1;
      slot.tag = 16'($urandom);
      slot.seq = 8'($urandom);
      slot.family = 1'($urandom);
      slot.dst = {$urandom, $urandom, $urandom, $urandom};
      slot.root_valid = ($urandom_range(0, 19) != 0);
      slot.root_addr = ($urandom_range(0, 29) == 0) ? 16'($urandom) :
          16'($urandom_range(0, depth_of(0) - 1));
      slot.default_valid = 1'($urandom);
      slot.default_data = 16'($urandom);
      return slot;
    endfunction

    // ------------------------------------------------------------------------
    // Driver
    // ------------------------------------------------------------------------
    task automatic drive(slot_t slot);
      longint entry;
      int ram = slot.ram;
      @(negedge clk);
      entry = cycle;
      s_valid         <= slot.valid;
      s_cmd           <= slot.cmd;
      s_op            <= slot.op;
      s_ram           <= slot.ram;
      s_addr          <= slot.addr;
      s_data          <= slot.data;
      s_tag           <= slot.tag;
      s_seq           <= slot.seq;
      s_family        <= slot.family;
      s_dst           <= slot.dst;
      s_root_valid    <= slot.root_valid;
      s_root_addr     <= slot.root_addr;
      s_default_valid <= slot.default_valid;
      s_default_data  <= slot.default_data;
      if (!slot.valid) return;
      expected.push_back(walk(slot));
      due.push_back(entry + STAGES);
      if (!slot.cmd) return;
      if (ram < LEVELS[g]) begin
        if (slot.op == `RP_LKP_OP_WRITE) node_image[ram][slot.addr] = slot.data;
        if (slot.op == `RP_LKP_OP_READ) begin
          read_expected[entry+3*ram+1] = node_image[ram].exists(slot.addr) ?
              node_image[ram][slot.addr] : '0;
        end
      end else if (slot.ram == `RP_LKP_RAM_RESULT) begin
        if (slot.op == `RP_LKP_OP_WRITE) result_image[slot.addr] = slot.data[15:0];
        if (slot.op == `RP_LKP_OP_READ) begin
          read_expected[entry+3*LEVELS[g]+1] =
              NODE_W'(result_image.exists(slot.addr) ? result_image[slot.addr] : 16'd0);
        end
      end
    endtask

    // ------------------------------------------------------------------------
    // Output check
    // ------------------------------------------------------------------------
    always @(negedge clk) begin
      result_t want;
      if (rst_n) begin
        if (read_valid) begin
          if (!read_expected.exists(cycle)) begin
            $error("config %0d: read word out of turn in cycle %0d", g, cycle);
            errors++;
          end else if (read_data !== read_expected[cycle]) begin
            $error("config %0d: read word %h, expected %h", g, read_data, read_expected[cycle]);
            errors++;
          end
          read_expected.delete(cycle);
          reads++;
        end else if (read_expected.exists(cycle)) begin
          $error("config %0d: read word missing in cycle %0d", g, cycle);
          errors++;
          read_expected.delete(cycle);
        end
        if (m_valid) begin
          if (expected.size() == 0) begin
            $error("config %0d: result with nothing expected", g);
            errors++;
          end else begin
            want = expected.pop_front();
            if (due.pop_front() != cycle) begin
              $error("config %0d: result in cycle %0d, not %0d cycles after entry", g, cycle,
                     STAGES);
              errors++;
            end
            checked++;
            if (!want.cmd) begin
              seen_depth[want.depth]++;
              if (want.error) seen_error[want.error_info[21:20]]++;
              else if (want.hit && want.len != 0) seen_hit++;
              else if (want.hit) seen_default++;
            end
            if (m_cmd !== want.cmd || m_op !== want.op ||
                (!want.cmd && (m_tag !== want.tag || m_seq !== want.seq || m_hit !== want.hit ||
                               m_len !== want.len || m_data !== want.data ||
                               m_error !== want.error ||
                               (want.error && m_error_info !== want.error_info)))) begin
              $error("config %0d, %0d: result %b %h %b %0d %h %b %h, not %b %h %b %0d %h %b %h", g,
                     cycle, m_cmd, m_tag, m_hit, m_len, m_data, m_error, m_error_info, want.cmd,
                     want.tag, want.hit, want.len, want.data, want.error, want.error_info);
              errors++;
            end
          end
        end else if (due.size() != 0 && due[0] <= cycle) begin
          $error("config %0d: result missing in cycle %0d", g, cycle);
          errors++;
          void'(due.pop_front());
          void'(expected.pop_front());
        end
        if (errors >= MAX_ERRORS) begin
          $display("TEST FAILED: %0d errors", errors);
          $finish;
        end
      end
    end

    // ------------------------------------------------------------------------
    // Stimulus
    // ------------------------------------------------------------------------
    initial begin
      slot_t slot;
      wait (rst_n);

      // Tables written by bubbles
      for (int k = 0; k < LEVELS[g]; k++)
      for (int a = 0; a < depth_of(k); a++)
      drive(bubble(`RP_LKP_OP_WRITE, 5'(k), a, random_node(k)));
      for (int a = 0; a < RESULT_DEPTH[g]; a++)
      drive(bubble(`RP_LKP_OP_WRITE, `RP_LKP_RAM_RESULT, a, random_bits()));

      // Read back the first word of every RAM
      for (int k = 0; k < LEVELS[g]; k++) drive(bubble(`RP_LKP_OP_READ, 5'(k), 0, random_bits()));
      drive(bubble(`RP_LKP_OP_READ, `RP_LKP_RAM_RESULT, 0, random_bits()));

      // Walks down every level on chunk 0, ending in a child at the last level
      for (int k = 0; k < LEVELS[g]; k++) begin
        automatic bit [NODE_W-1:0] node = random_node(k);
        node[31:16] = 16'd0;
        node[158]   = 1'b1;
        drive(bubble(`RP_LKP_OP_WRITE, 5'(k), 0, node));
      end
      for (int family = 0; family < 2; family++) begin
        slot = lookup();
        slot.family = 1'(family);
        slot.dst = '0;
        slot.root_valid = 1'b1;
        slot.root_addr = 16'd0;
        drive(slot);
      end

      // Lookups with bubbles and idle cycles mixed in
      for (int n = 0; n < RANDOM_SLOTS; n++) begin
        automatic int pick = $urandom_range(0, 99);
        automatic int level = $urandom_range(0, LEVELS[g]);
        automatic int ram = (level == LEVELS[g]) ? `RP_LKP_RAM_RESULT : level;
        automatic
        int
        addr = $urandom_range(
            0, (level == LEVELS[g]) ? RESULT_DEPTH[g] - 1 : depth_of(level) - 1
        );
        if (pick < 5) begin
          drive(bubble(
                `RP_LKP_OP_WRITE,
                5'(ram),
                addr,
                (level == LEVELS[g]) ? random_bits() : random_node(
                    level)
                ));
        end else if (pick < 6) begin
          drive(bubble(`RP_LKP_OP_READ, 5'(ram), addr, random_bits()));
        end else if (pick < 7) begin
          drive(bubble(`RP_LKP_OP_COMMIT, 5'($urandom), addr, random_bits()));
        end else if (pick < 8) begin
          drive(bubble(2'($urandom_range(0, 1)), 5'($urandom_range(20, 31)), addr, random_bits()));
        end else if (pick < 12) begin
          slot.valid = 0;
          drive(slot);
        end else begin
          drive(lookup());
        end
      end

      slot.valid = 0;
      drive(slot);
      repeat (STAGES + 4) @(posedge clk);
      if (expected.size() != 0 || read_expected.size() != 0) begin
        $error("config %0d: %0d results and %0d read words never came out", g, expected.size(),
               read_expected.size());
        errors++;
      end
      $display("config %0d: walks ending at each depth %p", g, seen_depth);
      $display("config %0d: %0d trie hits, %0d defaults, errors of each kind %p, %0d read words",
               g, seen_hit, seen_default, seen_error, reads);
      if (seen_hit == 0 || seen_default == 0 || seen_error[0] == 0 || seen_error[1] == 0 ||
          seen_depth[LEVELS[g]] == 0 || reads < LEVELS[g] + 1) begin
        $error("config %0d: a walk case was never met", g);
        errors++;
      end
      done[g] = 1'b1;
    end
  end

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (&done);
    if (checked < CONFIGS * RANDOM_SLOTS / 2) begin
      $error("only %0d results checked", checked);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED: %0d results checked", checked);
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #20_000_000;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
