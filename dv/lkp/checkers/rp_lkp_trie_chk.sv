// ============================================================================
// rp_lkp_trie_chk.sv : route walk RAM and latency assertions
// ============================================================================
`include "rp_lkp_defs.vh"

module rp_lkp_trie_chk #(
    parameter TRIE_LEVELS = 11
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_valid,
    input logic                    s_cmd,
    input logic [`RP_LKP_OP_W-1:0] s_op,
    input logic                    m_valid,
    input logic                    m_cmd,
    input logic [`RP_LKP_OP_W-1:0] m_op,
    input logic                    read_valid,
    input logic [   TRIE_LEVELS:0] stage_valid,
    input logic [   TRIE_LEVELS:0] stage_cmd,
    input logic [   TRIE_LEVELS:0] ram_lookup,
    input logic [   TRIE_LEVELS:0] ram_write,
    input logic [   TRIE_LEVELS:0] ram_read
);

  localparam int STAGES = TRIE_LEVELS * `RP_LKP_LEVEL_STAGES + `RP_LKP_RESULT_STAGES;

  // ==========================================================================
  // RAM accesses
  // ==========================================================================
  // Index TRIE_LEVELS is the route result RAM.
  for (genvar k = 0; k <= TRIE_LEVELS; k++) begin : g_ram
    wire access = ram_lookup[k] | ram_write[k] | ram_read[k];
    wire read_write = ram_write[k] & (ram_lookup[k] | ram_read[k]);
    wire bubble_access = ram_write[k] | ram_read[k];

    a_read_and_write :
    assert property (@(posedge clk) disable iff (!rst_n) !read_write)
    else $error("trie RAM %0d read and written in one cycle", k);

    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {ram_lookup[k], ram_write[k], ram_read[k]}
    ))
    else $error("trie RAM %0d has more than one access in one cycle", k);

    a_slot_present :
    assert property (@(posedge clk) disable iff (!rst_n) access |-> stage_valid[k])
    else $error("trie RAM %0d enabled for an empty slot", k);

    a_lookup_slot :
    assert property (@(posedge clk) disable iff (!rst_n) ram_lookup[k] |-> !stage_cmd[k])
    else $error("trie RAM %0d read for a walk in a bubble slot", k);

    a_bubble_slot :
    assert property (@(posedge clk) disable iff (!rst_n) bubble_access |-> stage_cmd[k])
    else $error("trie RAM %0d accessed by a command outside a bubble", k);
  end

  // ==========================================================================
  // Latency
  // ==========================================================================
  // Slots entered during reset never leave, so the history is cleared with it.
  logic [STAGES-1:0] valid_history;
  logic [STAGES-1:0] cmd_history;
  logic [`RP_LKP_OP_W*STAGES-1:0] op_history;
  logic read_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_history <= '0;
      read_history  <= 1'b0;
    end else begin
      valid_history <= {valid_history[STAGES-2:0], s_valid};
      read_history  <= |ram_read;
    end
    cmd_history <= {cmd_history[STAGES-2:0], s_cmd};
    op_history  <= {op_history[`RP_LKP_OP_W*(STAGES-1)-1:0], s_op};
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid == valid_history[STAGES-1])
  else
    $error(
        "route result valid %b, slot valid %b %0d cycles before",
        m_valid,
        valid_history[STAGES-1],
        STAGES
    );

  a_bubble_out :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |->
      m_cmd == cmd_history[STAGES-1] &&
      (!m_cmd || m_op == op_history[`RP_LKP_OP_W*(STAGES-1)+:`RP_LKP_OP_W]))
  else $error("route result bubble flag or operation differs from its slot");

  a_read_report :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid == read_history)
  else $error("read word not reported in the cycle after its RAM access");

endmodule

bind rp_lkp_trie rp_lkp_trie_chk #(
    .TRIE_LEVELS(TRIE_LEVELS)
) u_trie_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_valid    (s_valid),
    .s_cmd      (s_cmd),
    .s_op       (s_op),
    .m_valid    (m_valid),
    .m_cmd      (m_cmd),
    .m_op       (m_op),
    .read_valid (read_valid),
    .stage_valid(stage_valid),
    .stage_cmd  (stage_cmd),
    .ram_lookup (ram_lookup),
    .ram_write  (ram_write),
    .ram_read   (ram_read)
);
