// ============================================================================
// rp_lkp_head_chk.sv : head-slot arbiter and credit assertions
// ============================================================================
`include "rp_lkp_defs.vh"

module rp_lkp_head_chk #(
    parameter int CREDITS    = 42,
    parameter int FORCE_WAIT = 16
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_key_valid,
    input logic                     s_key_ready,
    input logic                     cmd_valid,
    input logic                     cmd_launch,
    input logic [ `RP_LKP_OP_W-1:0] cmd_op,
    input logic                     credit_return,
    input logic                     m_trie_valid,
    input logic                     m_trie_cmd,
    input logic [`RP_LKP_SEQ_W-1:0] m_trie_seq,
    input logic                     m_acl_valid,
    input logic                     m_acl_cmd,
    input logic                     active_bank,
    input logic [`RP_LKP_SEQ_W-1:0] update_seq,
    input logic                     root_ready,
    input logic                     root_we
);

  // ==========================================================================
  // Reference state
  // ==========================================================================
  logic                     key_accept;
  int                       outstanding;
  int                       passed;
  logic [`RP_LKP_SEQ_W-1:0] launches;
  logic                     bank;
  logic [              1:0] slot_reg;
  logic [              1:0] slot_out_reg;
  logic [`RP_LKP_SEQ_W-1:0] stamp_reg;
  logic [`RP_LKP_SEQ_W-1:0] stamp_out_reg;
  logic                     commit_slot_reg;
  logic                     started_reg;

  assign key_accept = s_key_valid && s_key_ready;

  // Credits out, keys let past the waiting command, launches and bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 0;
      passed      <= 0;
      launches    <= '0;
      bank        <= 1'b0;
    end else begin
      outstanding <= outstanding + int'(key_accept) - int'(credit_return);
      if (cmd_launch) passed <= 0;
      else if (cmd_valid && key_accept) passed <= passed + 1;
      if (cmd_launch) launches <= launches + 1'b1;
      if (commit_slot_reg) bank <= ~bank;
    end
  end

  // Slot contents two stages on: bit 0 a key, bit 1 a bubble
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_reg        <= '0;
      slot_out_reg    <= '0;
      commit_slot_reg <= 1'b0;
      started_reg     <= 1'b0;
    end else begin
      slot_reg        <= {cmd_launch, key_accept};
      slot_out_reg    <= slot_reg;
      commit_slot_reg <= cmd_launch && cmd_op == `RP_LKP_OP_COMMIT;
      started_reg     <= 1'b1;
    end
    stamp_reg     <= update_seq;
    stamp_out_reg <= stamp_reg;
  end

  // ==========================================================================
  // Reset
  // ==========================================================================
  a_no_key_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_key_ready)
  else $error("rp_lkp_head: s_key_ready high in reset");

  a_no_launch_in_reset :
  assert property (@(posedge clk) !rst_n |-> !cmd_launch)
  else $error("rp_lkp_head: command launched in reset");

  // ==========================================================================
  // Credits
  // ==========================================================================
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding >= 0 && outstanding <= CREDITS)
  else $error("rp_lkp_head: %0d credits out of %0d", $sampled(outstanding), CREDITS);

  a_credit_empty :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding == CREDITS |-> !s_key_ready)
  else $error("rp_lkp_head: key ready with every credit taken");

  a_credit_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding < CREDITS && !(cmd_valid && passed == FORCE_WAIT - 1) |-> s_key_ready)
  else $error("rp_lkp_head: key held back with %0d credits out", $sampled(outstanding));

  // ==========================================================================
  // Head slot
  // ==========================================================================
  a_one_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !(cmd_launch && key_accept))
  else $error("rp_lkp_head: key and command in one head slot");

  a_launch_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_launch |-> cmd_valid)
  else $error("rp_lkp_head: launch with no command");

  a_launch_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && !key_accept |-> cmd_launch)
  else $error("rp_lkp_head: command left a free head slot unused");

  a_forced_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && passed == FORCE_WAIT - 1 |-> !s_key_ready && cmd_launch)
  else $error("rp_lkp_head: no forced slot after %0d keys", $sampled(passed));

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) passed <= FORCE_WAIT - 1)
  else $error("rp_lkp_head: command passed by %0d keys", $sampled(passed));

  // ==========================================================================
  // Slot outputs and update sequence
  // ==========================================================================
  a_seq_count :
  assert property (@(posedge clk) disable iff (!rst_n) update_seq == launches)
  else
    $error(
        "rp_lkp_head: sequence %0d after %0d launches", $sampled(update_seq), $sampled(launches)
    );

  a_slot_timing :
  assert property (@(posedge clk) disable iff (!rst_n || !started_reg)
      m_trie_valid == |slot_out_reg && m_trie_cmd == slot_out_reg[1] &&
      m_acl_valid == m_trie_valid && m_acl_cmd == m_trie_cmd)
  else $error("rp_lkp_head: slot outputs out of step with the head slot");

  a_seq_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_out_reg[0] |-> m_trie_seq == stamp_out_reg)
  else
    $error(
        "rp_lkp_head: key stamped %0d, expected %0d", $sampled(m_trie_seq), $sampled(stamp_out_reg)
    );

  // ==========================================================================
  // Root banks
  // ==========================================================================
  a_bank :
  assert property (@(posedge clk) disable iff (!rst_n) active_bank == bank)
  else $error("rp_lkp_head: active bank %0d, expected %0d", $sampled(active_bank), $sampled(bank));

  a_root_write_commit :
  assert property (@(posedge clk) disable iff (!rst_n) root_we |-> !commit_slot_reg)
  else $error("rp_lkp_head: root write at the edge of a bank flip");

  a_root_ready_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_slot_reg |-> !root_ready)
  else $error("rp_lkp_head: root access open in the cycle of a flip");

endmodule

bind rp_lkp_head rp_lkp_head_chk #(
    .CREDITS   (CREDITS),
    .FORCE_WAIT(FORCE_WAIT)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_key_valid  (s_key_valid),
    .s_key_ready  (s_key_ready),
    .cmd_valid    (cmd_valid),
    .cmd_launch   (cmd_launch),
    .cmd_op       (cmd_op),
    .credit_return(credit_return),
    .m_trie_valid (m_trie_valid),
    .m_trie_cmd   (m_trie_cmd),
    .m_trie_seq   (m_trie_seq),
    .m_acl_valid  (m_acl_valid),
    .m_acl_cmd    (m_acl_cmd),
    .active_bank  (active_bank),
    .update_seq   (update_seq),
    .root_ready   (root_ready),
    .root_we      (root_we)
);
