// ============================================================================
// rp_lkp_rule_chk.sv : slot RAM access and rule stage timing assertions
// ============================================================================
`include "rp_lkp_defs.vh"

module rp_lkp_rule_chk #(
    parameter int BUCKETS = 1024
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_valid,
    input logic                       s_cmd,
    input logic [   `RP_LKP_OP_W-1:0] s_op,
    input logic [  `RP_LKP_RAM_W-1:0] s_ram,
    input logic                       s_hit,
    input logic                       s_error,
    input logic [`RP_LKP_TADDR_W-1:0] s_bucket,
    input logic [  `RP_LKP_SLOTS-1:0] slot_enable,
    input logic [  `RP_LKP_SLOTS-1:0] slot_write,
    input logic                       m_valid,
    input logic                       m_cmd,
    input logic                       read_valid
);

  // verilog_format: off
  localparam int STAGES    = `RP_LKP_RULE_STAGES;
  localparam int ALL_SLOTS = (1 << `RP_LKP_SLOTS) - 1;
  // verilog_format: on

  // ==========================================================================
  // Slot decode
  // ==========================================================================
  logic lookup;
  logic bubble;
  logic bubble_access;
  logic bubble_read;
  logic [1:0] bubble_slot;

  assign lookup = s_valid && !s_cmd;
  assign bubble = s_valid && s_cmd;
  assign bubble_slot = s_ram[1:0];
  assign bubble_access = bubble && (s_ram >= `RP_LKP_RAM_SLOT0) &&
      (s_ram < `RP_LKP_RAM_SLOT0 + `RP_LKP_SLOTS) &&
      (s_op == `RP_LKP_OP_WRITE || s_op == `RP_LKP_OP_READ);
  assign bubble_read = bubble_access && s_op == `RP_LKP_OP_READ;

  // ==========================================================================
  // RAM access
  // ==========================================================================
  a_enable_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) slot_enable != '0 |-> s_valid)
  else $error("rp_lkp_rule: slot RAM enabled in an empty slot");

  a_lookup_reads_bucket :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup |-> slot_enable == (s_hit && !s_error && s_bucket < BUCKETS ? ALL_SLOTS : 0))
  else $error("rp_lkp_rule: lookup read %b for bucket %0d hit %b", slot_enable, s_bucket, s_hit);

  a_bubble_own_ram :
  assert property (@(posedge clk) disable iff (!rst_n)
      bubble |-> slot_enable == (bubble_access ? (1 << bubble_slot) : 0))
  else $error("rp_lkp_rule: bubble for RAM %0d enabled %b", s_ram, slot_enable);

  a_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_write != '0 |-> bubble_access && s_op == `RP_LKP_OP_WRITE && slot_enable == slot_write)
  else $error("rp_lkp_rule: slot write %b with enables %b", slot_write, slot_enable);

  a_write_one_ram :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slot_write))
  else $error("rp_lkp_rule: more than one slot RAM written");

  // ==========================================================================
  // Stage timing
  // ==========================================================================
  a_fixed_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid |-> ##STAGES m_valid && m_cmd == $past(
      s_cmd, STAGES
  ))
  else $error("rp_lkp_rule: slot not out %0d cycles after entry", STAGES);

  a_no_extra_out :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> $past(s_valid, STAGES))
  else $error("rp_lkp_rule: result without a slot %0d cycles before", STAGES);

  a_read_reported :
  assert property (@(posedge clk) disable iff (!rst_n) bubble_read |=> read_valid)
  else $error("rp_lkp_rule: READ not reported the next cycle");

  a_read_asked :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> $past(bubble_read))
  else $error("rp_lkp_rule: read data without a READ");

endmodule

bind rp_lkp_rule rp_lkp_rule_chk #(
    .BUCKETS(BUCKETS)
) u_rule_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_valid    (s_valid),
    .s_cmd      (s_cmd),
    .s_op       (s_op),
    .s_ram      (s_ram),
    .s_hit      (s_hit),
    .s_error    (s_error),
    .s_bucket   (s_bucket),
    .slot_enable(slot_enable),
    .slot_write (slot_write),
    .m_valid    (m_valid),
    .m_cmd      (m_cmd),
    .read_valid (read_valid)
);
