// ============================================================================
// rp_lkp_rule.v : bucket slot RAMs, rule compare and winner select
// ============================================================================
`include "rp_lkp_defs.vh"

module rp_lkp_rule #(
    parameter BUCKETS = 1024
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // Bucket from the ACL walk
    input  wire                        s_valid,
    input  wire                        s_cmd,
    input  wire [    `RP_LKP_OP_W-1:0] s_op,
    input  wire [   `RP_LKP_RAM_W-1:0] s_ram,
    input  wire [ `RP_LKP_TADDR_W-1:0] s_addr,
    input  wire [  `RP_LKP_SLOT_W-1:0] s_data,
    input  wire [  `RP_LKP_AKEY_W-1:0] s_key,
    input  wire                        s_bank,
    input  wire                        s_hit,
    input  wire [ `RP_LKP_TADDR_W-1:0] s_bucket,
    input  wire [`RP_LKP_ACTION_W-1:0] s_default,
    input  wire                        s_error,
    input  wire [   `RP_LKP_ERR_W-1:0] s_error_info,
    // ACL result to the join
    output wire                        m_valid,
    output wire                        m_cmd,
    output wire                        m_hit,
    output wire [  `RP_LKP_RULE_W-1:0] m_rule,
    output wire [`RP_LKP_ACTION_W-1:0] m_action,
    output wire [`RP_LKP_ACTION_W-1:0] m_default,
    output wire                        m_error,
    output wire [   `RP_LKP_ERR_W-1:0] m_error_info,
    // Bubble read data
    output wire                        read_valid,
    output wire [  `RP_LKP_SLOT_W-1:0] read_data
);

  // verilog_format: off
  localparam            SLOTS        = `RP_LKP_SLOTS;
  localparam            SLOT_W       = `RP_LKP_SLOT_W;
  localparam            KEY_W        = `RP_LKP_AKEY_W;
  localparam            ACTION_W     = `RP_LKP_ACTION_W;
  localparam            PRIO_W       = `RP_LKP_PRIO_W;
  localparam            RULE_W       = `RP_LKP_RULE_W;
  localparam            ERR_W        = `RP_LKP_ERR_W;
  localparam            ADDR_W       = `RP_LKP_TADDR_W;
  localparam            BUCKET_W     = $clog2(BUCKETS);
  localparam            RANK_W       = PRIO_W + RULE_W;
  localparam            PAIRS        = SLOTS * (SLOTS - 1) / 2;
  localparam [    31:0] BUCKET_WORD  = BUCKETS;
  localparam [ADDR_W:0] BUCKET_LIMIT = BUCKET_WORD[ADDR_W:0];
  // Slot RAMs are numbered 20 to 23, so the top three bits pick the group
  localparam [     2:0] SLOT_GROUP   = 3'b101;
  // verilog_format: on

  // ==========================================================================
  // Slot access
  // ==========================================================================
  wire                    bucket_in_range = ({1'b0, s_bucket} < BUCKET_LIMIT);
  wire                    bucket_lookup = s_valid & ~s_cmd & s_hit & ~s_error;
  wire                    slot_read = bucket_lookup & bucket_in_range;
  wire                    bucket_error = bucket_lookup & ~bucket_in_range;

  wire                    bubble = s_valid & s_cmd & (s_ram[`RP_LKP_RAM_W-1:2] == SLOT_GROUP);
  wire                    bubble_write = bubble & (s_op == `RP_LKP_OP_WRITE);
  wire                    bubble_read = bubble & (s_op == `RP_LKP_OP_READ);
  wire [             1:0] bubble_slot = s_ram[1:0];

  wire [SLOTS*SLOT_W-1:0] slot_word;
  wire [       SLOTS-1:0] slot_enable;
  wire [       SLOTS-1:0] slot_write;

  genvar i;
  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_slot
      wire bubble_here = (bubble_slot == i);

      // Each RAM takes a command address only for its own bubble. The mux is
      // kept per RAM to split the address fan-out and to keep the other RAMs'
      // address pins still during a slot write.
      wire [BUCKET_W-1:0] ram_addr = (s_cmd & bubble_here) ?
          s_addr[BUCKET_W-1:0] : s_bucket[BUCKET_W-1:0];

      assign slot_enable[i] = slot_read | ((bubble_write | bubble_read) & bubble_here);
      assign slot_write[i]  = bubble_write & bubble_here;

      rp_ram_sp #(
          .DEPTH(BUCKETS),
          .WIDTH(SLOT_W)
      ) u_ram (
          .clk  (clk),
          .ce   (slot_enable[i]),
          .we   (slot_write[i]),
          .addr (ram_addr),
          .wdata(s_data),
          .rdata(slot_word[i*SLOT_W+:SLOT_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Compare stage registers
  // ==========================================================================
  reg                cmp_valid_reg;
  reg                cmp_cmd_reg;
  reg                cmp_read_reg;
  reg [   KEY_W-1:0] cmp_key_reg;
  reg                cmp_bank_reg;
  reg [ACTION_W-1:0] cmp_default_reg;
  reg                cmp_error_reg;
  reg [   ERR_W-1:0] cmp_error_info_reg;

  always @(posedge clk)
    if (!rst_n) cmp_valid_reg <= 1'b0;
    else if (s_valid | cmp_valid_reg) cmp_valid_reg <= s_valid;

  always @(posedge clk)
    if (s_valid) begin
      cmp_cmd_reg <= s_cmd;
      cmp_read_reg <= slot_read;
      cmp_default_reg <= s_default;
      cmp_error_reg <= s_error | bucket_error;
      cmp_error_info_reg <= bucket_error ?
          {`RP_LKP_ERR_RANGE, `RP_LKP_ERR_LEVEL_END, s_bucket} : s_error_info;
    end

  always @(posedge clk)
    if (slot_read) begin
      cmp_key_reg  <= s_key;
      cmp_bank_reg <= s_bank;
    end

  // ==========================================================================
  // Slot compare
  // ==========================================================================
  wire [SLOTS-1:0] slot_match;

  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_match
      wire match;

      rp_lkp_rule_match u_match (
          .slot (slot_word[i*SLOT_W+:SLOT_W]),
          .key  (cmp_key_reg),
          .bank (cmp_bank_reg),
          .match(match)
      );

      assign slot_match[i] = cmp_read_reg & match;
    end
  endgenerate

  // ==========================================================================
  // Pairwise rank order
  // ==========================================================================
  // Rank is {priority, rule ID}. The six pair compares run beside the field
  // compares, so the select stage holds no comparator. An equal rank goes to
  // the lower slot, which keeps the winner one-hot.
  wire [SLOTS*RANK_W-1:0] slot_rank;

  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_rank
      assign slot_rank[i*RANK_W+:RANK_W] = {
        slot_word[i*SLOT_W+`RP_LKP_SL_PRIO_LSB+:PRIO_W],
        slot_word[i*SLOT_W+`RP_LKP_SL_RULE_LSB+:RULE_W]
      };
    end
  endgenerate

  wire [RANK_W-1:0] rank0 = slot_rank[0*RANK_W+:RANK_W];
  wire [RANK_W-1:0] rank1 = slot_rank[1*RANK_W+:RANK_W];
  wire [RANK_W-1:0] rank2 = slot_rank[2*RANK_W+:RANK_W];
  wire [RANK_W-1:0] rank3 = slot_rank[3*RANK_W+:RANK_W];

  wire [PAIRS-1:0] ranked_first = {
    rank2 <= rank3, rank1 <= rank3, rank1 <= rank2, rank0 <= rank3, rank0 <= rank2, rank0 <= rank1
  };

  // ==========================================================================
  // Select stage registers
  // ==========================================================================
  reg sel_valid_reg;
  reg sel_cmd_reg;
  reg [SLOTS-1:0] sel_match_reg;
  reg [PAIRS-1:0] sel_first_reg;
  reg [SLOTS*RULE_W-1:0] sel_rule_reg;
  reg [SLOTS*ACTION_W-1:0] sel_action_reg;
  reg [ACTION_W-1:0] sel_default_reg;
  reg sel_error_reg;
  reg [ERR_W-1:0] sel_error_info_reg;

  integer slot;

  always @(posedge clk)
    if (!rst_n) sel_valid_reg <= 1'b0;
    else if (cmp_valid_reg | sel_valid_reg) sel_valid_reg <= cmp_valid_reg;

  always @(posedge clk)
    if (cmp_valid_reg) begin
      sel_cmd_reg        <= cmp_cmd_reg;
      sel_match_reg      <= slot_match;
      sel_default_reg    <= cmp_default_reg;
      sel_error_reg      <= cmp_error_reg;
      sel_error_info_reg <= cmp_error_info_reg;
    end

  always @(posedge clk)
    if (cmp_read_reg) begin
      sel_first_reg <= ranked_first;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        sel_rule_reg[slot*RULE_W+:RULE_W] <= slot_word[slot*SLOT_W+`RP_LKP_SL_RULE_LSB+:RULE_W];
        sel_action_reg[slot*ACTION_W+:ACTION_W] <=
            slot_word[slot*SLOT_W+`RP_LKP_SL_ACTION_LSB+:ACTION_W];
      end
    end

  // ==========================================================================
  // Winner select
  // ==========================================================================
  wire [SLOTS-1:0] hit = sel_match_reg;
  wire             first01 = sel_first_reg[0];
  wire             first02 = sel_first_reg[1];
  wire             first03 = sel_first_reg[2];
  wire             first12 = sel_first_reg[3];
  wire             first13 = sel_first_reg[4];
  wire             first23 = sel_first_reg[5];

  // A matching slot wins when it is ranked before every other matching slot
  wire [SLOTS-1:0] win;
  assign win[0] = hit[0] & (~hit[1] | first01) & (~hit[2] | first02) & (~hit[3] | first03);
  assign win[1] = hit[1] & (~hit[0] | ~first01) & (~hit[2] | first12) & (~hit[3] | first13);
  assign win[2] = hit[2] & (~hit[0] | ~first02) & (~hit[1] | ~first12) & (~hit[3] | first23);
  assign win[3] = hit[3] & (~hit[0] | ~first03) & (~hit[1] | ~first13) & (~hit[2] | ~first23);

  reg [  RULE_W-1:0] win_rule;
  reg [ACTION_W-1:0] win_action;

  always @(*) begin
    win_rule   = {RULE_W{1'b0}};
    win_action = {ACTION_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      win_rule   = win_rule | ({RULE_W{win[slot]}} & sel_rule_reg[slot*RULE_W+:RULE_W]);
      win_action = win_action | ({ACTION_W{win[slot]}} & sel_action_reg[slot*ACTION_W+:ACTION_W]);
    end
  end

  wire                acl_hit = (|hit) & ~sel_error_reg;

  // ==========================================================================
  // Result registers
  // ==========================================================================
  reg                 out_valid_reg;
  reg                 out_cmd_reg;
  reg                 out_hit_reg;
  reg  [  RULE_W-1:0] out_rule_reg;
  reg  [ACTION_W-1:0] out_action_reg;
  reg  [ACTION_W-1:0] out_default_reg;
  reg                 out_error_reg;
  reg  [   ERR_W-1:0] out_error_info_reg;

  always @(posedge clk)
    if (!rst_n) out_valid_reg <= 1'b0;
    else if (sel_valid_reg | out_valid_reg) out_valid_reg <= sel_valid_reg;

  always @(posedge clk)
    if (sel_valid_reg) begin
      out_cmd_reg        <= sel_cmd_reg;
      out_hit_reg        <= acl_hit;
      out_rule_reg       <= acl_hit ? win_rule : {RULE_W{1'b0}};
      out_action_reg     <= acl_hit ? win_action : sel_default_reg;
      out_default_reg    <= sel_default_reg;
      out_error_reg      <= sel_error_reg;
      out_error_info_reg <= sel_error_info_reg;
    end

  assign m_valid      = out_valid_reg;
  assign m_cmd        = out_cmd_reg;
  assign m_hit        = out_hit_reg;
  assign m_rule       = out_rule_reg;
  assign m_action     = out_action_reg;
  assign m_default    = out_default_reg;
  assign m_error      = out_error_reg;
  assign m_error_info = out_error_info_reg;

  // ==========================================================================
  // Read data
  // ==========================================================================
  reg       read_valid_reg;
  reg [1:0] read_slot_reg;

  always @(posedge clk)
    if (!rst_n) read_valid_reg <= 1'b0;
    else if (bubble_read | read_valid_reg) read_valid_reg <= bubble_read;

  always @(posedge clk) if (bubble_read) read_slot_reg <= bubble_slot;

  assign read_valid = read_valid_reg;
  assign read_data  = slot_word[read_slot_reg*SLOT_W+:SLOT_W];

  // ==========================================================================
  // Unused
  // ==========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // Addresses above the slot RAM size never reach a read: a lookup's bucket is
  // range-checked and a command's address is checked before it is queued.
  wire unused_addr = ^{s_addr[ADDR_W-1:BUCKET_W], s_bucket[ADDR_W-1:BUCKET_W]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
