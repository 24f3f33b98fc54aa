// ============================================================================
// tb_lkp_trie_level.sv : trie level decode unit testbench
// ============================================================================
`include "rp_lkp_defs.vh"

module tb_lkp_trie_level;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // verilog_format: off
  localparam int CONFIGS       = 3;
  localparam int STAGES        = 3;
  localparam int RANDOM_SLOTS  = 3000;
  localparam int MAX_ERRORS    = 20;
  localparam int NODE_W        = `RP_LKP_TNODE_W;
  localparam int WALK_W        = `RP_LKP_WALK_W;
  localparam int V4_LAST       = 5;
  localparam int V6_LAST       = 10;
  // verilog_format: on

  // One middle level with an uneven next level, the IPv4 last level and the
  // IPv6 last level
  localparam int LEVEL[CONFIGS] = '{2, 5, 10};
  localparam int DEPTH[CONFIGS] = '{32, 16, 16};
  localparam int NEXT_DEPTH[CONFIGS] = '{100, 24, 0};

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
  // Reference
  // ==========================================================================
  typedef struct {
    bit              valid;
    bit              cmd;
    bit [1:0]        op;
    bit [4:0]        ram;
    bit [15:0]       addr;
    bit              reads;
    bit [NODE_W-1:0] lane;
    bit              best_valid;
    bit [16:0]       best_addr;
    bit [7:0]        best_len;
    bit              error;
    bit [21:0]       error_info;
    int              match_length;
  } slot_t;

  function automatic int count_ones(bit [NODE_W-1:0] bits, int low, int count);
    int total = 0;
    for (int b = 0; b < count; b++) total += bits[low+b];
    return total;
  endfunction

  // Walk step of interface section 6.1 for one node
  function automatic slot_t step(slot_t in, int level, int next_depth, bit [NODE_W-1:0] node);
    slot_t out = in;
    int chunk;
    int found = 0;
    int index = 0;
    int child;
    bit last;
    out.match_length = 0;
    if (in.cmd || !in.reads) return out;
    chunk = in.lane[WALK_W-1-6*level-:6];
    for (int l = 6; l >= 1; l--) begin
      index = (1 << l) - 2 + (chunk >> (6 - l));
      if (node[32+index]) begin
        found = l;
        break;
      end
    end
    if (found != 0) begin
      out.best_valid = 1'b1;
      out.best_addr = node[15:0] + count_ones(node, 32, index);
      out.best_len = 6 * level + found;
      out.match_length = found;
    end
    out.reads = 1'b0;
    if (node[158+chunk]) begin
      last  = (level == V6_LAST) || (in.lane[WALK_W] == 1'b0 && level == V4_LAST);
      child = node[31:16] + count_ones(node, 158, chunk);
      if (last) begin
        out.error = 1'b1;
        out.error_info = {2'd1, 4'(level), in.addr};
      end else if (child >= next_depth) begin
        out.error = 1'b1;
        out.error_info = {2'd0, 4'(level + 1), 16'(child)};
      end else begin
        out.reads = 1'b1;
        out.addr  = 16'(child);
      end
    end
    return out;
  endfunction

  function automatic bit [NODE_W-1:0] random_bits();
    bit [NODE_W-1:0] value;
    for (int b = 0; b < NODE_W; b += 32) value[b+:32] = $urandom;
    return value;
  endfunction

  // Key whose level chunk is the given value
  function automatic bit [WALK_W-1:0] key_with(int level, int chunk);
    bit [WALK_W-1:0] key = {$urandom, $urandom, $urandom};
    key[WALK_W-1-6*level-:6] = 6'(chunk);
    return key;
  endfunction

  // ==========================================================================
  // Levels under test
  // ==========================================================================
  for (genvar g = 0; g < CONFIGS; g++) begin : g_config
    logic              s_valid = 1'b0;
    logic              s_cmd;
    logic [       1:0] s_op;
    logic [       4:0] s_ram;
    logic [      15:0] s_addr;
    logic              s_reads;
    logic [NODE_W-1:0] s_lane;
    logic              s_best_valid;
    logic [      16:0] s_best_addr;
    logic [       7:0] s_best_len;
    logic              s_error;
    logic [      21:0] s_error_info;
    logic              m_valid;
    logic              m_cmd;
    logic [       1:0] m_op;
    logic [       4:0] m_ram;
    logic [      15:0] m_addr;
    logic              m_reads;
    logic [NODE_W-1:0] m_lane;
    logic              m_best_valid;
    logic [      16:0] m_best_addr;
    logic [       7:0] m_best_len;
    logic              m_error;
    logic [      21:0] m_error_info;
    logic              ram_lookup;
    logic              ram_write;
    logic              ram_read;
    logic              read_valid;
    logic [NODE_W-1:0] read_data;

    rp_lkp_trie_level #(
        .LEVEL     (LEVEL[g]),
        .DEPTH     (DEPTH[g]),
        .NEXT_DEPTH(NEXT_DEPTH[g]),
        .V4_LAST   (V4_LAST),
        .V6_LAST   (V6_LAST)
    ) u_dut (
        .clk         (clk),
        .rst_n       (rst_n),
        .s_valid     (s_valid),
        .s_cmd       (s_cmd),
        .s_op        (s_op),
        .s_ram       (s_ram),
        .s_addr      (s_addr),
        .s_reads     (s_reads),
        .s_lane      (s_lane),
        .s_best_valid(s_best_valid),
        .s_best_addr (s_best_addr),
        .s_best_len  (s_best_len),
        .s_error     (s_error),
        .s_error_info(s_error_info),
        .m_valid     (m_valid),
        .m_cmd       (m_cmd),
        .m_op        (m_op),
        .m_ram       (m_ram),
        .m_addr      (m_addr),
        .m_reads     (m_reads),
        .m_lane      (m_lane),
        .m_best_valid(m_best_valid),
        .m_best_addr (m_best_addr),
        .m_best_len  (m_best_len),
        .m_error     (m_error),
        .m_error_info(m_error_info),
        .ram_lookup  (ram_lookup),
        .ram_write   (ram_write),
        .ram_read    (ram_read),
        .read_valid  (read_valid),
        .read_data   (read_data)
    );

    bit [NODE_W-1:0] image[DEPTH[g]];
    slot_t expected[$];
    longint due[$];
    bit [NODE_W-1:0] read_expected[$];
    longint read_due[$];
    int directed = 0;
    int seen_length[7] = '{default: 0};
    int seen_range = 0;
    int seen_last = 0;
    int seen_child = 0;

    // ------------------------------------------------------------------------
    // Driver
    // ------------------------------------------------------------------------
    task automatic drive(slot_t slot);
      bit ram_here = slot.cmd && slot.ram == 5'(LEVEL[g]);
      longint entry;
      @(negedge clk);
      entry = cycle;
      s_valid      <= slot.valid;
      s_cmd        <= slot.cmd;
      s_op         <= slot.op;
      s_ram        <= slot.ram;
      s_addr       <= slot.addr;
      s_reads      <= slot.reads;
      s_lane       <= slot.lane;
      s_best_valid <= slot.best_valid;
      s_best_addr  <= slot.best_addr;
      s_best_len   <= slot.best_len;
      s_error      <= slot.error;
      s_error_info <= slot.error_info;
      if (!slot.valid) return;
      if (ram_here && slot.op == `RP_LKP_OP_READ) begin
        read_expected.push_back(image[slot.addr]);
        read_due.push_back(entry + 1);
      end
      expected.push_back(step(slot, LEVEL[g], NEXT_DEPTH[g], image[slot.addr%DEPTH[g]]));
      due.push_back(entry + STAGES);
      if (ram_here && slot.op == `RP_LKP_OP_WRITE) image[slot.addr] = slot.lane;
    endtask

    function automatic slot_t bubble(bit [1:0] op, bit [4:0] ram, int addr, bit [NODE_W-1:0] data);
      slot_t slot;
      slot.valid = 1'b1;
      slot.cmd   = 1'b1;
      slot.op    = op;
      slot.ram   = ram;
      slot.addr  = 16'(addr);
      slot.lane  = data;
      return slot;
    endfunction

    function automatic slot_t lookup(int addr, bit [WALK_W-1:0] key, bit family);
      slot_t slot;
      slot.valid            = 1'b1;
      slot.reads            = 1'b1;
      slot.addr             = 16'(addr);
      slot.lane             = random_bits();
      slot.lane[WALK_W-1:0] = key;
      slot.lane[WALK_W]     = family;
      slot.best_valid       = 1'($urandom);
      slot.best_addr        = 17'($urandom);
      slot.best_len         = 8'($urandom_range(0, 6 * LEVEL[g]));
      return slot;
    endfunction

    task automatic write_node(int addr, bit [NODE_W-1:0] node);
      drive(bubble(`RP_LKP_OP_WRITE, 5'(LEVEL[g]), addr, node));
    endtask

    // ------------------------------------------------------------------------
    // Output check
    // ------------------------------------------------------------------------
    always @(negedge clk) begin
      if (rst_n) begin
        if (ram_lookup !== (s_valid & s_reads & !s_cmd)) begin
          $error("config %0d: node read enable %b for a slot with reads %b", g, ram_lookup,
                 s_reads);
          errors++;
        end
        if (read_valid) begin
          if (read_due.size() == 0 || read_due[0] != cycle) begin
            $error("config %0d: read word out of turn in cycle %0d", g, cycle);
            errors++;
          end else if (read_data !== read_expected[0]) begin
            $error("config %0d: read word %h, expected %h", g, read_data, read_expected[0]);
            errors++;
          end
          if (read_due.size() != 0) begin
            void'(read_due.pop_front());
            void'(read_expected.pop_front());
          end
        end else if (read_due.size() != 0 && read_due[0] <= cycle) begin
          $error("config %0d: read word missing in cycle %0d", g, cycle);
          errors++;
          void'(read_due.pop_front());
          void'(read_expected.pop_front());
        end
        if (m_valid) begin
          slot_t want;
          if (expected.size() == 0) begin
            $error("config %0d: slot out with nothing expected", g);
            errors++;
          end else begin
            want = expected.pop_front();
            if (due.pop_front() != cycle) begin
              $error("config %0d: slot out in cycle %0d, not %0d cycles after entry", g, cycle,
                     STAGES);
              errors++;
            end
            checked++;
            seen_length[want.match_length]++;
            if (want.reads) seen_child++;
            if (want.error && !want.cmd && want.error_info[21:20] == 2'd0) seen_range++;
            if (want.error && !want.cmd && want.error_info[21:20] == 2'd1) seen_last++;
            if (m_cmd !== want.cmd || m_op !== want.op || m_ram !== want.ram ||
                m_lane !== want.lane || m_reads !== want.reads || m_error !== want.error ||
                (want.reads && m_addr !== want.addr) || (want.cmd && m_addr !== want.addr) ||
                (want.error && m_error_info !== want.error_info) ||
                m_best_valid !== want.best_valid ||
                (want.best_valid && (m_best_addr !== want.best_addr ||
                                     m_best_len !== want.best_len))) begin
              $error("config %0d, %0d: out %b %b %h %b/%h/%0d %b/%h, not %b %b %h %b/%h/%0d %b/%h",
                     g, cycle, m_cmd, m_reads, m_addr, m_best_valid, m_best_addr, m_best_len,
                     m_error, m_error_info, want.cmd, want.reads, want.addr, want.best_valid,
                     want.best_addr, want.best_len, want.error, want.error_info);
              errors++;
            end
          end
        end else if (due.size() != 0 && due[0] <= cycle) begin
          $error("config %0d: slot missing in cycle %0d", g, cycle);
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
      bit [NODE_W-1:0] node;
      bit [WALK_W-1:0] key;
      slot_t slot;
      int chunk;
      int index;

      wait (rst_n);

      // Random image, written by bubbles
      for (int a = 0; a < DEPTH[g]; a++) begin
        node = random_bits();
        node[31:16] = 16'($urandom_range(0, NEXT_DEPTH[g] + 8));
        write_node(a, node);
      end

      // Read back two words
      drive(bubble(`RP_LKP_OP_READ, 5'(LEVEL[g]), 1, '0));
      drive(bubble(`RP_LKP_OP_READ, 5'(LEVEL[g]), DEPTH[g] - 1, '0));

      // Every length l from 1 to 6, with bits set below it
      for (int l = 1; l <= 6; l++) begin
        for (int repeat_count = 0; repeat_count < 4; repeat_count++) begin
          chunk = $urandom_range(0, 63);
          node  = random_bits();
          for (int longer = l + 1; longer <= 6; longer++)
          node[32+(1<<longer)-2+(chunk>>(6-longer))] = 1'b0;
          index = (1 << l) - 2 + (chunk >> (6 - l));
          node[32+index] = 1'b1;
          node[158+chunk] = 1'b0;
          write_node(2, node);
          drive(lookup(2, key_with(LEVEL[g], chunk), 1'($urandom)));
          directed++;
        end
      end

      // No prefix bit on the path keeps the earlier best match
      node = '0;
      node[15:0] = 16'hFFF0;
      write_node(3, node);
      drive(lookup(3, key_with(LEVEL[g], 17), 1'b1));

      // Result address past 16 bits
      node = '1;
      node[15:0] = 16'hFFFF;
      node[158+:64] = '0;
      write_node(3, node);
      drive(lookup(3, key_with(LEVEL[g], 63), 1'b1));

      // Child bit 0 and child bit 63 with every child bit set
      node = random_bits();
      node[158+:64] = '1;
      node[31:16] = 16'd0;
      write_node(4, node);
      drive(lookup(4, key_with(LEVEL[g], 0), 1'b1));
      drive(lookup(4, key_with(LEVEL[g], 0), 1'b0));
      node[31:16] = 16'(NEXT_DEPTH[g] > 64 ? NEXT_DEPTH[g] - 64 : 0);
      write_node(4, node);
      drive(lookup(4, key_with(LEVEL[g], 63), 1'b1));
      drive(lookup(4, key_with(LEVEL[g], 63), 1'b0));

      // Child address at and past the next level's size, and past 16 bits
      node = random_bits();
      node[158+:64] = '1;
      node[31:16] = 16'(NEXT_DEPTH[g] - 10);
      write_node(5, node);
      drive(lookup(5, key_with(LEVEL[g], 9), 1'b1));
      drive(lookup(5, key_with(LEVEL[g], 10), 1'b1));
      drive(lookup(5, key_with(LEVEL[g], 11), 1'b1));
      drive(lookup(5, key_with(LEVEL[g], 10), 1'b0));
      node[31:16] = 16'hFFF0;
      write_node(5, node);
      drive(lookup(5, key_with(LEVEL[g], 40), 1'b1));
      directed += 7;

      // Slots that read nothing: ended walks, errors and other bubbles
      slot = lookup(6, key_with(LEVEL[g], 5), 1'b1);
      slot.reads = 1'b0;
      drive(slot);
      slot.error = 1'b1;
      slot.error_info = 22'h2A_5A5A;
      drive(slot);
      drive(bubble(`RP_LKP_OP_COMMIT, 5'(LEVEL[g]), 0, random_bits()));
      drive(bubble(`RP_LKP_OP_WRITE, 5'(LEVEL[g] + 1), 0, random_bits()));
      drive(bubble(`RP_LKP_OP_READ, `RP_LKP_RAM_RESULT, 0, random_bits()));

      // Random nodes and keys, with bubbles and idle cycles mixed in
      for (int n = 0; n < RANDOM_SLOTS; n++) begin
        automatic int pick = $urandom_range(0, 99);
        automatic int addr = $urandom_range(0, DEPTH[g] - 1);
        if (pick < 10) begin
          node = random_bits();
          node[31:16] = 16'($urandom_range(0, NEXT_DEPTH[g] + 8));
          write_node(addr, node);
        end else if (pick < 13) begin
          drive(bubble(`RP_LKP_OP_READ, 5'(LEVEL[g]), addr, random_bits()));
        end else if (pick < 18) begin
          slot.valid = 1'b0;
          drive(slot);
        end else begin
          slot = lookup(addr, {$urandom, $urandom, $urandom}, 1'($urandom));
          slot.reads = ($urandom_range(0, 9) != 0);
          drive(slot);
        end
      end

      slot.valid = 1'b0;
      drive(slot);
      repeat (STAGES + 2) @(posedge clk);
      if (expected.size() != 0 || read_due.size() != 0) begin
        $error("config %0d: %0d slots and %0d read words never came out", g, expected.size(),
               read_due.size());
        errors++;
      end
      $display("config %0d (level %0d): %0d directed lookups, lengths %p", g, LEVEL[g], directed,
               seen_length);
      $display("config %0d: %0d children, %0d range and %0d last-level errors", g, seen_child,
               seen_range, seen_last);
      for (int l = 1; l <= 6; l++) begin
        if (seen_length[l] == 0) begin
          $error("config %0d: no match of length %0d", g, l);
          errors++;
        end
      end
      if ((LEVEL[g] != V6_LAST && (seen_range == 0 || seen_child == 0)) ||
          (LEVEL[g] >= V4_LAST && seen_last == 0)) begin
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
      $error("only %0d slots checked", checked);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED: %0d slots checked", checked);
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #10_000_000;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
