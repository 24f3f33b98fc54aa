// ============================================================================
// rp_lkp_acl_level.v : one ACL tree level with its node RAM
// ============================================================================
`include "rp_lkp_defs.vh"

module rp_lkp_acl_level #(
    parameter LEVEL      = 0,
    parameter DEPTH      = 64,
    parameter NEXT_DEPTH = 64,
    parameter LAST       = 0
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Slot entering the level
    input  wire                       s_valid,
    input  wire                       s_cmd,
    input  wire [   `RP_LKP_OP_W-1:0] s_op,
    input  wire [  `RP_LKP_RAM_W-1:0] s_ram,
    input  wire [`RP_LKP_TADDR_W-1:0] s_addr,
    input  wire [ `RP_LKP_SLOT_W-1:0] s_payload,
    input  wire                       s_bank,
    input  wire                       s_read,
    input  wire                       s_hit,
    input  wire                       s_error,
    input  wire [  `RP_LKP_ERR_W-1:0] s_error_info,
    // Slot leaving the level
    output wire                       m_valid,
    output wire                       m_cmd,
    output wire [   `RP_LKP_OP_W-1:0] m_op,
    output wire [  `RP_LKP_RAM_W-1:0] m_ram,
    output wire [`RP_LKP_TADDR_W-1:0] m_addr,
    output wire [ `RP_LKP_SLOT_W-1:0] m_payload,
    output wire                       m_bank,
    output wire                       m_read,
    output wire                       m_hit,
    output wire                       m_error,
    output wire [  `RP_LKP_ERR_W-1:0] m_error_info,
    // RAM access
    output wire                       ram_enable,
    output wire                       ram_write,
    // Bubble read of this level's RAM
    output wire                       read_start,
    output wire [`RP_LKP_ANODE_W-1:0] read_data
);

  // verilog_format: off
  localparam        ADDR_W      = $clog2(DEPTH);
  localparam        KEY_W       = `RP_LKP_AKEY_W;
  localparam        PAD_W       = (1 << `RP_LKP_AN_OFFSET_W) + `RP_LKP_CUT_MAX;
  localparam        NODE_W      = `RP_LKP_ANODE_W;
  localparam        CHECK_ROOT  = (LEVEL == 0);
  localparam [31:0] RAM_WORD    = {27'd0, `RP_LKP_RAM_ACL0} + LEVEL;
  localparam [31:0] LEVEL_WORD  = LEVEL;
  localparam [31:0] NEXT_WORD   = LEVEL + 1;
  localparam [31:0] DEPTH_WORD  = DEPTH;
  localparam [31:0] NEXT_LIMIT  = NEXT_DEPTH;

  localparam [      `RP_LKP_RAM_W-1:0] RAM_NUMBER  = RAM_WORD[`RP_LKP_RAM_W-1:0];
  localparam [`RP_LKP_ERR_LEVEL_W-1:0] LEVEL_ID    = LEVEL_WORD[`RP_LKP_ERR_LEVEL_W-1:0];
  localparam [`RP_LKP_ERR_LEVEL_W-1:0] NEXT_ID     = NEXT_WORD[`RP_LKP_ERR_LEVEL_W-1:0];
  localparam [      `RP_LKP_TADDR_W:0] ROOT_LIMIT  = DEPTH_WORD[`RP_LKP_TADDR_W:0];
  localparam [      `RP_LKP_TADDR_W:0] CHILD_LIMIT = NEXT_LIMIT[`RP_LKP_TADDR_W:0];
  // verilog_format: on

  // ==========================================================================
  // Node access
  // ==========================================================================
  // Only the root address arrives unchecked. Deeper addresses were checked
  // by the child add of the level above.
  wire              root_in_range = ({1'b0, s_addr} < ROOT_LIMIT);
  wire              in_range = CHECK_ROOT ? root_in_range : 1'b1;

  wire              lookup = s_valid & ~s_cmd;
  wire              node_read = lookup & s_read & in_range;
  wire              root_error = lookup & s_read & ~in_range;

  wire              bubble = s_valid & s_cmd & (s_ram == RAM_NUMBER);
  wire              bubble_write = bubble & (s_op == `RP_LKP_OP_WRITE);
  wire              bubble_read = bubble & (s_op == `RP_LKP_OP_READ);
  wire              ram_ce = node_read | bubble_write | bubble_read;

  wire [NODE_W-1:0] node;

  rp_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(NODE_W)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (bubble_write),
      .addr (s_addr[ADDR_W-1:0]),
      .wdata(s_payload[NODE_W-1:0]),
      .rdata(node)
  );

  assign ram_enable = ram_ce;
  assign ram_write  = bubble_write;
  assign read_start = bubble_read;
  assign read_data  = node;

  // ==========================================================================
  // Node stage registers
  // ==========================================================================
  reg                       node_valid_reg;
  reg                       node_cmd_reg;
  reg [   `RP_LKP_OP_W-1:0] node_op_reg;
  reg [  `RP_LKP_RAM_W-1:0] node_ram_reg;
  reg [`RP_LKP_TADDR_W-1:0] node_addr_reg;
  reg [ `RP_LKP_SLOT_W-1:0] node_payload_reg;
  reg                       node_bank_reg;
  reg                       node_read_reg;
  reg                       node_hit_reg;
  reg                       node_error_reg;
  reg [  `RP_LKP_ERR_W-1:0] node_error_info_reg;

  always @(posedge clk)
    if (!rst_n) node_valid_reg <= 1'b0;
    else if (s_valid | node_valid_reg) node_valid_reg <= s_valid;

  always @(posedge clk)
    if (s_valid) begin
      node_cmd_reg        <= s_cmd;
      node_op_reg         <= s_op;
      node_ram_reg        <= s_ram;
      node_addr_reg       <= s_addr;
      node_payload_reg    <= s_payload;
      node_bank_reg       <= s_bank;
      node_read_reg       <= node_read;
      node_hit_reg        <= s_hit;
      node_error_reg      <= s_error | root_error;
      node_error_info_reg <= root_error ? {`RP_LKP_ERR_RANGE, LEVEL_ID, s_addr} : s_error_info;
    end

  // ==========================================================================
  // Node decode and cut select
  // ==========================================================================
  wire [`RP_LKP_AN_KIND_W-1:0] kind = node[`RP_LKP_AN_KIND_LSB+:`RP_LKP_AN_KIND_W];
  wire [`RP_LKP_TADDR_W-1:0] base = node[`RP_LKP_AN_ADDR_LSB+:`RP_LKP_TADDR_W];
  wire [`RP_LKP_AN_OFFSET_W-1:0] offset = node[`RP_LKP_AN_OFFSET_LSB+:`RP_LKP_AN_OFFSET_W];
  wire [`RP_LKP_AN_WIDTH_W-1:0] width = node[`RP_LKP_AN_WIDTH_LSB+:`RP_LKP_AN_WIDTH_W];

  wire width_ok = (width != 3'd0) & (width <= `RP_LKP_CUT_MAX);
  wire is_empty = (kind == `RP_LKP_KIND_EMPTY);
  wire is_bucket = (kind == `RP_LKP_KIND_BUCKET);
  wire is_cut = (kind == `RP_LKP_KIND_CUT) & width_ok & (LAST == 0);
  wire node_fault = node_read_reg & ~(is_empty | is_bucket | is_cut);

  // Key bits above the key width read as zero, so the key is padded to the
  // full offset range plus one cut.
  wire [PAD_W-1:0] key_pad = {{(PAD_W - KEY_W) {1'b0}}, node_payload_reg[KEY_W-1:0]};
  wire [`RP_LKP_CUT_MAX-1:0] cut_bits = key_pad[{1'b0, offset}+:`RP_LKP_CUT_MAX];
  wire [`RP_LKP_CUT_MAX-1:0] cut_mask = ~({`RP_LKP_CUT_MAX{1'b1}} << width);

  wire leaf_or_cut = node_read_reg & (is_cut | is_bucket);
  wire [`RP_LKP_TADDR_W-1:0] walk_addr = leaf_or_cut ? base : node_addr_reg;
  wire walk_read = node_read_reg & is_cut;
  wire walk_hit = node_hit_reg | (node_read_reg & is_bucket);
  wire walk_error = node_error_reg | node_fault;
  wire [`RP_LKP_ERR_W-1:0] walk_error_info =
      node_fault ? {`RP_LKP_ERR_NODE, LEVEL_ID, node_addr_reg} : node_error_info_reg;

  // ==========================================================================
  // Cut stage registers
  // ==========================================================================
  reg cut_valid_reg;
  reg cut_cmd_reg;
  reg [`RP_LKP_OP_W-1:0] cut_op_reg;
  reg [`RP_LKP_RAM_W-1:0] cut_ram_reg;
  reg [`RP_LKP_TADDR_W-1:0] cut_addr_reg;
  reg [`RP_LKP_SLOT_W-1:0] cut_payload_reg;
  reg cut_bank_reg;
  reg cut_read_reg;
  reg cut_hit_reg;
  reg cut_error_reg;
  reg [`RP_LKP_ERR_W-1:0] cut_error_info_reg;
  reg [`RP_LKP_CUT_MAX-1:0] cut_field_reg;

  always @(posedge clk)
    if (!rst_n) cut_valid_reg <= 1'b0;
    else if (node_valid_reg | cut_valid_reg) cut_valid_reg <= node_valid_reg;

  always @(posedge clk)
    if (node_valid_reg) begin
      cut_cmd_reg        <= node_cmd_reg;
      cut_op_reg         <= node_op_reg;
      cut_ram_reg        <= node_ram_reg;
      cut_addr_reg       <= walk_addr;
      cut_payload_reg    <= node_payload_reg;
      cut_bank_reg       <= node_bank_reg;
      cut_read_reg       <= walk_read;
      cut_hit_reg        <= walk_hit;
      cut_error_reg      <= walk_error;
      cut_error_info_reg <= walk_error_info;
      cut_field_reg      <= cut_bits & cut_mask;
    end

  // ==========================================================================
  // Child add and range check
  // ==========================================================================
  wire [`RP_LKP_TADDR_W:0] child =
      {1'b0, cut_addr_reg} + {{(`RP_LKP_TADDR_W + 1 - `RP_LKP_CUT_MAX) {1'b0}}, cut_field_reg};
  wire child_in_range = (child < CHILD_LIMIT);
  wire child_error = cut_read_reg & ~child_in_range;

  wire [`RP_LKP_TADDR_W-1:0] next_addr = cut_read_reg ? child[`RP_LKP_TADDR_W-1:0] : cut_addr_reg;
  wire next_read = cut_read_reg & child_in_range;
  wire next_error = cut_error_reg | child_error;
  wire [`RP_LKP_ERR_W-1:0] next_error_info =
      child_error ? {`RP_LKP_ERR_RANGE, NEXT_ID, child[`RP_LKP_TADDR_W-1:0]} : cut_error_info_reg;

  // ==========================================================================
  // Level output registers
  // ==========================================================================
  reg out_valid_reg;
  reg out_cmd_reg;
  reg [`RP_LKP_OP_W-1:0] out_op_reg;
  reg [`RP_LKP_RAM_W-1:0] out_ram_reg;
  reg [`RP_LKP_TADDR_W-1:0] out_addr_reg;
  reg [`RP_LKP_SLOT_W-1:0] out_payload_reg;
  reg out_bank_reg;
  reg out_read_reg;
  reg out_hit_reg;
  reg out_error_reg;
  reg [`RP_LKP_ERR_W-1:0] out_error_info_reg;

  always @(posedge clk)
    if (!rst_n) out_valid_reg <= 1'b0;
    else if (cut_valid_reg | out_valid_reg) out_valid_reg <= cut_valid_reg;

  always @(posedge clk)
    if (cut_valid_reg) begin
      out_cmd_reg        <= cut_cmd_reg;
      out_op_reg         <= cut_op_reg;
      out_ram_reg        <= cut_ram_reg;
      out_addr_reg       <= next_addr;
      out_payload_reg    <= cut_payload_reg;
      out_bank_reg       <= cut_bank_reg;
      out_read_reg       <= next_read;
      out_hit_reg        <= cut_hit_reg;
      out_error_reg      <= next_error;
      out_error_info_reg <= next_error_info;
    end

  assign m_valid      = out_valid_reg;
  assign m_cmd        = out_cmd_reg;
  assign m_op         = out_op_reg;
  assign m_ram        = out_ram_reg;
  assign m_addr       = out_addr_reg;
  assign m_payload    = out_payload_reg;
  assign m_bank       = out_bank_reg;
  assign m_read       = out_read_reg;
  assign m_hit        = out_hit_reg;
  assign m_error      = out_error_reg;
  assign m_error_info = out_error_info_reg;

endmodule
