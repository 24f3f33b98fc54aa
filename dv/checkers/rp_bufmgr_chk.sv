// ============================================================================
// rp_bufmgr_chk.sv : bound assertions for the buffer manager
// ============================================================================
`include "rp_tm_defs.vh"

module rp_bufmgr_chk #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096,
    parameter QD_BITS         = 38
) (
    input logic clk,
    input logic rst_n,

    input logic                   s_dec_valid,
    input logic                   s_dec_ready,
    input logic                   s_dec_drop,
    input logic [`RP_NCELL_W-1:0] s_dec_ncells,
    input logic [  `RP_LEN_W-1:0] s_dec_len,
    input logic [  NUM_PORTS-1:0] s_dec_dest,

    input logic                         m_grant_valid,
    input logic                         m_grant_ready,
    input logic [$clog2(NUM_CELLS)-1:0] m_grant_cell,
    input logic                         m_grant_first,
    input logic                         m_grant_last,
    input logic                         m_grant_drop,

    input logic                         m_pkt_valid,
    input logic                         m_pkt_ready,
    input logic [$clog2(NUM_CELLS)-1:0] m_pkt_id,
    input logic [$clog2(NUM_CELLS)-1:0] m_pkt_last,
    input logic [        NUM_PORTS-1:0] m_pkt_dest,

    input logic                         s_ltw_valid,
    input logic                         s_ltw_ready,
    input logic [$clog2(NUM_CELLS)-1:0] s_ltw_cell,
    input logic [          QD_BITS-1:0] s_ltw_qd,

    input logic                         s_lpf_valid,
    input logic                         s_lpf_ready,
    input logic [$clog2(NUM_CELLS)-1:0] s_lpf_cell,
    input logic                         s_lpf_rsp_valid,

    input logic                         s_lrd_valid,
    input logic                         s_lrd_ready,
    input logic [$clog2(NUM_CELLS)-1:0] s_lrd_cell,
    input logic                         s_lrd_rsp_valid,

    input logic                       s_det_valid,
    input logic                       s_det_ready,
    input logic [        QD_BITS-1:0] s_det_qd,
    input logic [$clog2(NUM_CELLS):0] s_det_count,

    input logic                         s_dsc_valid,
    input logic                         s_dsc_ready,
    input logic [$clog2(NUM_CELLS)-1:0] s_dsc_id,

    input logic                         s_rdec_valid,
    input logic                         s_rdec_ready,
    input logic [$clog2(NUM_CELLS)-1:0] s_rdec_id,

    input logic                            m_wcr_valid,
    input logic                            m_wcr_ready,
    input logic [$clog2(COPY_ENTRIES)-1:0] m_wcr_copy,

    input logic                         cfree_valid,
    input logic [$clog2(NUM_CELLS)-1:0] cfree_cell,
    input logic                         wfree_valid,
    input logic [$clog2(NUM_CELLS)-1:0] wfree_cell,
    input logic                         alloc_take,
    input logic [$clog2(NUM_CELLS)-1:0] alloc_cell,
    input logic [  $clog2(NUM_CELLS):0] stat_free_cells,

    input logic                         lw_valid,
    input logic                         lw_ready,
    input logic [$clog2(NUM_CELLS)-1:0] lw_cell,
    input logic                         wlk_valid,
    input logic                         wlk_ready,
    input logic [                  2:0] link_wb_used,
    input logic [                  2:0] desc_wb_used
);

  localparam int LINK_WB_DEPTH = 4;
  localparam int DESC_WB_DEPTH = 7;
  localparam int WALK_WAIT_MAX = 7;

  import rp_chk_pkg::*;

  // ==========================================================================
  // Handshake stability
  // ==========================================================================
  a_dec_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(
      s_dec_valid, s_dec_ready, {s_dec_drop, s_dec_ncells, s_dec_len, s_dec_dest}
  ))
  else $error("s_dec changed before its handshake");

  a_grant_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(
      m_grant_valid, m_grant_ready, {m_grant_cell, m_grant_first, m_grant_last, m_grant_drop}
  ))
  else $error("m_grant changed before its handshake");

  a_pkt_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(
      m_pkt_valid, m_pkt_ready, {m_pkt_id, m_pkt_last, m_pkt_dest}
  ))
  else $error("m_pkt changed before its handshake");

  a_ltw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(
      s_ltw_valid, s_ltw_ready, {s_ltw_cell, s_ltw_qd}
  ))
  else $error("s_ltw changed before its handshake");

  a_lpf_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(s_lpf_valid, s_lpf_ready, s_lpf_cell))
  else $error("s_lpf changed before its handshake");

  a_lrd_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(s_lrd_valid, s_lrd_ready, s_lrd_cell))
  else $error("s_lrd changed before its handshake");

  a_det_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(
      s_det_valid, s_det_ready, {s_det_qd, s_det_count}
  ))
  else $error("s_det changed before its handshake");

  a_dsc_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(s_dsc_valid, s_dsc_ready, s_dsc_id))
  else $error("s_dsc changed before its handshake");

  a_rdec_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(
      s_rdec_valid, s_rdec_ready, s_rdec_id
  ))
  else $error("s_rdec changed before its handshake");

  a_wcr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(m_wcr_valid, m_wcr_ready, m_wcr_copy))
  else $error("m_wcr changed before its handshake");

  // ==========================================================================
  // Grant beats and read latency
  // ==========================================================================
  a_drop_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (m_grant_valid && m_grant_drop) |-> (m_grant_first && m_grant_last))
  else $error("drop beat without first and last");

  wire lrd_take = s_lrd_valid && s_lrd_ready;
  wire lpf_take = s_lpf_valid && s_lpf_ready;

  a_lrd_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) p_answer(lrd_take, s_lrd_rsp_valid))
  else $error("link read response missing");

  a_lrd_rsp_only :
  assert property (@(posedge clk) disable iff (!rst_n) p_asked(lrd_take, s_lrd_rsp_valid))
  else $error("link read response without request");

  a_lpf_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) p_answer(lpf_take, s_lpf_rsp_valid))
  else $error("prefetch response missing");

  a_lpf_rsp_only :
  assert property (@(posedge clk) disable iff (!rst_n) p_asked(lpf_take, s_lpf_rsp_valid))
  else $error("prefetch response without request");

  // ==========================================================================
  // Pointer ownership
  // ==========================================================================
  // The shadow bitmap marks every pointer handed out by the free list. Both
  // releases of a cycle land before its allocation, which may reuse them.
  bit allocated[NUM_CELLS];
  int alloc_count;

  wire cfree_bad = cfree_valid && !allocated[cfree_cell];
  wire same_release = cfree_valid && wfree_valid && (cfree_cell == wfree_cell);
  wire wfree_bad = wfree_valid && (!allocated[wfree_cell] || same_release);
  wire alloc_bad = alloc_take && allocated[alloc_cell] &&
                   !(cfree_valid && cfree_cell == alloc_cell) &&
                   !(wfree_valid && wfree_cell == alloc_cell);
  wire grant_bad = m_grant_valid && m_grant_ready && !m_grant_drop && !allocated[m_grant_cell];

  always @(posedge clk)
    if (!rst_n) begin
      allocated   <= '{default: 1'b0};
      alloc_count <= 0;
    end else begin
      if (cfree_valid) allocated[cfree_cell] <= 1'b0;
      if (wfree_valid) allocated[wfree_cell] <= 1'b0;
      if (alloc_take) allocated[alloc_cell] <= 1'b1;
      alloc_count <= alloc_count + int'(alloc_take) - int'(cfree_valid) - int'(wfree_valid);
    end

  a_cfree_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !cfree_bad)
  else $error("cell %0d freed while free", cfree_cell);

  a_wfree_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !wfree_bad)
  else $error("walker freed cell %0d while free", wfree_cell);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_bad)
  else $error("cell %0d allocated twice", alloc_cell);

  a_grant_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !grant_bad)
  else $error("granted cell %0d is not allocated", m_grant_cell);

  a_free_range :
  assert property (@(posedge clk) disable iff (!rst_n) stat_free_cells <= NUM_CELLS)
  else $error("free count %0d above the buffer size", stat_free_cells);

  a_free_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (int'(stat_free_cells) + alloc_count == NUM_CELLS))
  else $error("free count %0d disagrees with %0d allocated", stat_free_cells, alloc_count);

  // ==========================================================================
  // Write buffers and walker service
  // ==========================================================================
  wire lw_take = lw_valid && lw_ready;
  wire ltw_take = s_ltw_valid && s_ltw_ready;

  a_link_wb_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (lw_take || ltw_take) |-> (link_wb_used <= LINK_WB_DEPTH - 2))
  else $error("link write accepted into a full buffer");

  a_link_wb_range :
  assert property (@(posedge clk) disable iff (!rst_n) link_wb_used <= LINK_WB_DEPTH)
  else $error("link write buffer overflow");

  a_link_same_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (lw_take && ltw_take) |-> (lw_cell != s_ltw_cell))
  else $error("two link writes to one cell in one cycle");

  // One slot is always kept for a descriptor write, so none waits.
  a_desc_wb_room :
  assert property (@(posedge clk) disable iff (!rst_n) desc_wb_used <= DESC_WB_DEPTH - 1)
  else $error("descriptor write buffer holds no slot for a descriptor");

  a_dsc_taken :
  assert property (@(posedge clk) disable iff (!rst_n) s_dsc_valid |-> s_dsc_ready)
  else $error("descriptor write refused");

  int walk_wait;
  always @(posedge clk)
    if (!rst_n || !wlk_valid || wlk_ready) walk_wait <= 0;
    else walk_wait <= walk_wait + 1;

  a_walk_served :
  assert property (@(posedge clk) disable iff (!rst_n) walk_wait <= WALK_WAIT_MAX)
  else $error("walker refused a link read for %0d cycles", walk_wait);

endmodule

bind rp_bufmgr rp_bufmgr_chk #(
    .NUM_PORTS      (NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT),
    .CLASS_GROUPS   (CLASS_GROUPS),
    .NUM_CELLS      (NUM_CELLS),
    .COPY_ENTRIES   (COPY_ENTRIES),
    .QD_BITS        (QD_W)
) u_chk (.*);
