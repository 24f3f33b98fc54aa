// ============================================================================
// rp_lkp_out.v : result join, result FIFO and result events
// ============================================================================
`include "rp_lkp_defs.vh"

module rp_lkp_out #(
    parameter FIFO_DEPTH = 42
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // Route half
    input  wire                        s_route_valid,
    input  wire                        s_route_cmd,
    input  wire [    `RP_LKP_OP_W-1:0] s_route_op,
    input  wire [   `RP_LKP_TAG_W-1:0] s_route_tag,
    input  wire [   `RP_LKP_SEQ_W-1:0] s_route_seq,
    input  wire                        s_route_hit,
    input  wire [  `RP_LKP_PLEN_W-1:0] s_route_len,
    input  wire [ `RP_LKP_RDATA_W-1:0] s_route_data,
    input  wire                        s_route_error,
    input  wire [   `RP_LKP_ERR_W-1:0] s_route_error_info,
    // ACL half
    input  wire                        s_acl_valid,
    input  wire                        s_acl_cmd,
    input  wire                        s_acl_hit,
    input  wire [  `RP_LKP_RULE_W-1:0] s_acl_rule,
    input  wire [`RP_LKP_ACTION_W-1:0] s_acl_action,
    input  wire [`RP_LKP_ACTION_W-1:0] s_acl_default,
    input  wire                        s_acl_error,
    input  wire [   `RP_LKP_ERR_W-1:0] s_acl_error_info,
    // Results
    output wire                        m_result_valid,
    input  wire                        m_result_ready,
    output wire [   `RP_LKP_TAG_W-1:0] m_result_tag,
    output wire                        m_result_route_hit,
    output wire [  `RP_LKP_PLEN_W-1:0] m_result_route_len,
    output wire [ `RP_LKP_RDATA_W-1:0] m_result_route_data,
    output wire                        m_result_acl_hit,
    output wire [  `RP_LKP_RULE_W-1:0] m_result_acl_rule,
    output wire [`RP_LKP_ACTION_W-1:0] m_result_acl_action,
    output wire                        m_result_error,
    output wire [   `RP_LKP_SEQ_W-1:0] m_result_seq,
    // Credits and completions
    output wire                        credit_return,
    output wire                        cmd_done,
    // Events
    output wire                        evt_result,
    output wire                        evt_route_miss,
    output wire                        evt_acl_hit,
    output wire                        evt_error,
    output wire                        evt_error_side,
    output wire [   `RP_LKP_ERR_W-1:0] evt_error_info,
    output wire [   `RP_LKP_TAG_W-1:0] evt_error_tag
);

  // verilog_format: off
  localparam             TAG_W      = `RP_LKP_TAG_W;
  localparam             PLEN_W     = `RP_LKP_PLEN_W;
  localparam             RDATA_W    = `RP_LKP_RDATA_W;
  localparam             RULE_W     = `RP_LKP_RULE_W;
  localparam             ACTION_W   = `RP_LKP_ACTION_W;
  localparam             SEQ_W      = `RP_LKP_SEQ_W;
  localparam             ERR_W      = `RP_LKP_ERR_W;
  localparam             RESULT_W   = TAG_W + 1 + PLEN_W + RDATA_W + 1 + RULE_W + ACTION_W + 1 +
                                      SEQ_W;
  localparam             COUNT_W    = $clog2(FIFO_DEPTH + 1);
  localparam             PTR_W      = (FIFO_DEPTH > 1) ? $clog2(FIFO_DEPTH) : 1;
  localparam [     31:0] LAST_INDEX = FIFO_DEPTH - 1;
  localparam [PTR_W-1:0] LAST_PTR   = LAST_INDEX[PTR_W-1:0];
  // verilog_format: on

  // ==========================================================================
  // Join
  // ==========================================================================
  wire join_valid = s_route_valid & s_acl_valid;
  wire join_lookup = join_valid & ~s_route_cmd;
  wire join_bubble = join_valid & s_route_cmd;
  wire join_error = s_route_error | s_acl_error;

  wire route_hit = s_route_hit & ~join_error;
  wire [PLEN_W-1:0] route_len = join_error ? {PLEN_W{1'b0}} : s_route_len;
  wire [RDATA_W-1:0] route_data = join_error ? {RDATA_W{1'b0}} : s_route_data;
  wire acl_hit = s_acl_hit & ~join_error;
  wire [RULE_W-1:0] acl_rule = join_error ? {RULE_W{1'b0}} : s_acl_rule;
  wire [ACTION_W-1:0] acl_action = join_error ? s_acl_default : s_acl_action;

  wire [RESULT_W-1:0] push_data = {
    s_route_tag,
    route_hit,
    route_len,
    route_data,
    acl_hit,
    acl_rule,
    acl_action,
    join_error,
    s_route_seq
  };

  // ==========================================================================
  // Result FIFO
  // ==========================================================================
  // The FIFO holds exactly FIFO_DEPTH entries, because a power-of-two store
  // would pass the synthesis limit for a flop array. Credits bound the
  // results in flight to FIFO_DEPTH, so a push never meets a full FIFO.
  reg [RESULT_W-1:0] fifo_reg[0:FIFO_DEPTH-1];
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] fifo_count_reg;
  reg result_valid_reg;

  wire push = join_lookup;
  // The reset is synchronous, so valid is also gated with rst_n to keep it low
  // in the first cycle of a reset.
  wire result_valid = result_valid_reg & rst_n;
  wire pop = result_valid & m_result_ready;

  always @(posedge clk) if (push) fifo_reg[write_ptr_reg] <= push_data;

  wire write_wrap = (write_ptr_reg == LAST_PTR);
  wire read_wrap = (read_ptr_reg == LAST_PTR);
  wire [PTR_W-1:0] write_ptr_next = write_wrap ? {PTR_W{1'b0}} : write_ptr_reg + 1'b1;
  wire [PTR_W-1:0] read_ptr_next = read_wrap ? {PTR_W{1'b0}} : read_ptr_reg + 1'b1;
  wire [COUNT_W-1:0] fifo_count_next = push ? fifo_count_reg + 1'b1 : fifo_count_reg - 1'b1;
  wire fifo_count_en = push ^ pop;

  always @(posedge clk)
    if (!rst_n) write_ptr_reg <= {PTR_W{1'b0}};
    else if (push) write_ptr_reg <= write_ptr_next;

  always @(posedge clk)
    if (!rst_n) read_ptr_reg <= {PTR_W{1'b0}};
    else if (pop) read_ptr_reg <= read_ptr_next;

  always @(posedge clk)
    if (!rst_n) begin
      fifo_count_reg   <= {COUNT_W{1'b0}};
      result_valid_reg <= 1'b0;
    end else if (fifo_count_en) begin
      fifo_count_reg   <= fifo_count_next;
      result_valid_reg <= (fifo_count_next != {COUNT_W{1'b0}});
    end

  wire [ COUNT_W-1:0] fifo_count = fifo_count_reg;
  wire [RESULT_W-1:0] pop_data = fifo_reg[read_ptr_reg];

  assign m_result_valid = result_valid;

  assign {
    m_result_tag,
    m_result_route_hit,
    m_result_route_len,
    m_result_route_data,
    m_result_acl_hit,
    m_result_acl_rule,
    m_result_acl_action,
    m_result_error,
    m_result_seq
  } = pop_data;

  // ==========================================================================
  // Credits and completions
  // ==========================================================================
  reg credit_return_reg;
  reg cmd_done_reg;

  always @(posedge clk)
    if (!rst_n) begin
      credit_return_reg <= 1'b0;
      cmd_done_reg      <= 1'b0;
    end else begin
      if (pop | credit_return_reg) credit_return_reg <= pop;
      if (join_bubble | cmd_done_reg) cmd_done_reg <= join_bubble;
    end

  assign credit_return = credit_return_reg;
  assign cmd_done      = cmd_done_reg;

  // ==========================================================================
  // Events
  // ==========================================================================
  reg              evt_result_reg;
  reg              evt_route_miss_reg;
  reg              evt_acl_hit_reg;
  reg              evt_error_reg;
  reg              evt_error_side_reg;
  reg  [ERR_W-1:0] evt_error_info_reg;
  reg  [TAG_W-1:0] evt_error_tag_reg;

  wire             error_event = join_lookup & join_error;

  always @(posedge clk)
    if (!rst_n) begin
      evt_result_reg     <= 1'b0;
      evt_route_miss_reg <= 1'b0;
      evt_acl_hit_reg    <= 1'b0;
      evt_error_reg      <= 1'b0;
    end else if (join_lookup | evt_result_reg) begin
      evt_result_reg     <= join_lookup;
      evt_route_miss_reg <= join_lookup & ~route_hit;
      evt_acl_hit_reg    <= join_lookup & acl_hit;
      evt_error_reg      <= error_event;
    end

  // The route side is reported when both walks erred
  always @(posedge clk)
    if (error_event) begin
      evt_error_side_reg <= ~s_route_error;
      evt_error_info_reg <= s_route_error ? s_route_error_info : s_acl_error_info;
      evt_error_tag_reg  <= s_route_tag;
    end

  assign evt_result     = evt_result_reg;
  assign evt_route_miss = evt_route_miss_reg;
  assign evt_acl_hit    = evt_acl_hit_reg;
  assign evt_error      = evt_error_reg;
  assign evt_error_side = evt_error_side_reg;
  assign evt_error_info = evt_error_info_reg;
  assign evt_error_tag  = evt_error_tag_reg;

  // ==========================================================================
  // Unused
  // ==========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // The two halves carry the same slot, so only the route side's command
  // flag is used. The FIFO count is watched by the checker.
  wire unused_join = ^{s_route_op, s_acl_cmd, fifo_count};
  // verilator lint_on UNUSEDSIGNAL

endmodule
