// ============================================================================
// rp_qmgr_chk.sv : queue manager handshake and state assertions
// ============================================================================
`include "rp_tm_defs.vh"

module rp_qmgr_chk #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    clk,
    rst_n,
    s_app_valid,
    s_app_ready,
    s_app_queue,
    s_app_qd,
    s_app_tail,
    m_ltw_valid,
    m_ltw_ready,
    m_ltw_cell,
    m_ltw_qd,
    m_ctw_valid,
    m_ctw_ready,
    m_ctw_copy,
    m_ctw_qd,
    m_lpf_valid,
    m_lpf_ready,
    m_lpf_cell,
    m_lpf_rsp_valid,
    m_cpf_valid,
    m_cpf_ready,
    m_cpf_copy,
    m_cpf_rsp_valid,
    pick_valid,
    pick_queue,
    ps_valid,
    ps_queue,
    ps_qd,
    ha_valid,
    ha_queue,
    erf_valid,
    m_det_valid,
    m_det_ready,
    m_det_qd,
    m_det_count,
    q_dropmode,
    q_head_valid,
    q_nonempty,
    q_inflight,
    q_flush_pending,
    evt_q_flush_drop,
    head_qd,
    head_valid,
    next_valid,
    pf_pending,
    pf_discard,
    pkt_count,
    count_multi,
    cell_count,
    byte_count,
    rsp_tag_valid_reg,
    rsp_tag_copy_reg,
    app_wait_dec_reg,
    app_drop_fire,
    det_grant,
    drop_queue_reg,
    drop_left_reg
);

  // verilator lint_off UNUSEDPARAM
  // The shared parameter set and its derived widths are only partly used here.
  `include "rp_tm_params.vh"
  // verilator lint_on UNUSEDPARAM

  import rp_chk_pkg::*;

  localparam RSP_LAT = `RP_LINK_RD_LAT;
  localparam [GQ_W:0] QUEUE_COUNT = (GQ_W + 1)'(NUM_QUEUES);

  // ==========================================================================
  // Ports
  // ==========================================================================
  // verilog_format: off
  input logic                                  clk;
  input logic                                  rst_n;
  input logic                                  s_app_valid;
  input logic                                  s_app_ready;
  input logic [GQ_W-1:0]                       s_app_queue;
  input logic [QD_W-1:0]                       s_app_qd;
  input logic [ID_W-1:0]                       s_app_tail;
  input logic                                  m_ltw_valid;
  input logic                                  m_ltw_ready;
  input logic [CELL_W-1:0]                     m_ltw_cell;
  input logic [QD_W-1:0]                       m_ltw_qd;
  input logic                                  m_ctw_valid;
  input logic                                  m_ctw_ready;
  input logic [COPY_W-1:0]                     m_ctw_copy;
  input logic [QD_W-1:0]                       m_ctw_qd;
  input logic                                  m_lpf_valid;
  input logic                                  m_lpf_ready;
  input logic [CELL_W-1:0]                     m_lpf_cell;
  input logic                                  m_lpf_rsp_valid;
  input logic                                  m_cpf_valid;
  input logic                                  m_cpf_ready;
  input logic [COPY_W-1:0]                     m_cpf_copy;
  input logic                                  m_cpf_rsp_valid;
  input logic                                  pick_valid;
  input logic [GQ_W-1:0]                       pick_queue;
  input logic                                  ps_valid;
  input logic [GQ_W-1:0]                       ps_queue;
  input logic [QD_W-1:0]                       ps_qd;
  input logic                                  ha_valid;
  input logic [GQ_W-1:0]                       ha_queue;
  input logic                                  erf_valid;
  input logic                                  m_det_valid;
  input logic                                  m_det_ready;
  input logic [QD_W-1:0]                       m_det_qd;
  input logic [CNT_W-1:0]                      m_det_count;
  input logic [NUM_QUEUES-1:0]                 q_dropmode;
  input logic [NUM_QUEUES-1:0]                 q_head_valid;
  input logic [NUM_QUEUES-1:0]                 q_nonempty;
  input logic [NUM_QUEUES-1:0]                 q_inflight;
  input logic [NUM_QUEUES-1:0]                 q_flush_pending;
  input logic [NUM_QUEUES-1:0]                 evt_q_flush_drop;
  input logic [NUM_QUEUES*QD_W-1:0]            head_qd;
  input logic [NUM_QUEUES-1:0]                 head_valid;
  input logic [NUM_QUEUES-1:0]                 next_valid;
  input logic [NUM_QUEUES-1:0]                 pf_pending;
  input logic [NUM_QUEUES-1:0]                 pf_discard;
  input logic [NUM_QUEUES*CNT_W-1:0]           pkt_count;
  input logic [NUM_QUEUES-1:0]                 count_multi;
  input logic [NUM_QUEUES*CNT_W-1:0]           cell_count;
  input logic [NUM_QUEUES*QBYTES_W-1:0]        byte_count;
  input logic [RSP_LAT-1:0]                    rsp_tag_valid_reg;
  input logic [RSP_LAT-1:0]                    rsp_tag_copy_reg;
  input logic [NUM_QUEUES-1:0]                 app_wait_dec_reg;
  input logic                                  app_drop_fire;
  input logic [NUM_QUEUES-1:0]                 det_grant;
  input logic [GQ_W-1:0]                       drop_queue_reg;
  input logic [CNT_W-1:0]                      drop_left_reg;
  // verilog_format: on

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  a_app_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(
      s_app_valid, s_app_ready, {s_app_queue, s_app_qd, s_app_tail}
  ))
  else $error("s_app dropped or changed before its handshake");

  a_ltw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(
      m_ltw_valid, m_ltw_ready, {m_ltw_cell, m_ltw_qd}
  ))
  else $error("m_ltw dropped or changed before its handshake");

  a_ctw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(
      m_ctw_valid, m_ctw_ready, {m_ctw_copy, m_ctw_qd}
  ))
  else $error("m_ctw dropped or changed before its handshake");

  a_lpf_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(m_lpf_valid, m_lpf_ready, m_lpf_cell))
  else $error("m_lpf dropped or changed before its handshake");

  a_cpf_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(m_cpf_valid, m_cpf_ready, m_cpf_copy))
  else $error("m_cpf dropped or changed before its handshake");

  a_det_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(
      m_det_valid, m_det_ready, {m_det_qd, m_det_count}
  ))
  else $error("m_det dropped or changed before its handshake");

  a_one_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n) !(m_lpf_valid && m_cpf_valid))
  else $error("link and copy prefetch requested together");

  a_lpf_rsp :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_lpf_rsp_valid == (rsp_tag_valid_reg[RSP_LAT-1] && !rsp_tag_copy_reg[RSP_LAT-1]))
  else $error("link prefetch response out of step with its request");

  a_cpf_rsp :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cpf_rsp_valid == (rsp_tag_valid_reg[RSP_LAT-1] && rsp_tag_copy_reg[RSP_LAT-1]))
  else $error("copy prefetch response out of step with its request");

  // ==========================================================================
  // Pick, packet start and head advance
  // ==========================================================================
  a_pick_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid |-> {1'b0, pick_queue} < QUEUE_COUNT)
  else $error("pick names queue %0d out of range", pick_queue);

  a_pick_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && {1'b0, pick_queue} < QUEUE_COUNT |-> q_head_valid[pick_queue])
  else $error("pick of queue %0d without a valid head", pick_queue);

  logic [QD_W-1:0] picked_qd;
  always_comb begin
    picked_qd = '0;
    for (int i = 0; i < NUM_QUEUES; i++)
    if (pick_queue == GQ_W'(i)) picked_qd = head_qd[i*QD_W+:QD_W];
  end

  a_packet_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && {1'b0, pick_queue} < QUEUE_COUNT && q_head_valid[pick_queue] |=>
      ps_valid && ps_queue == $past(
      pick_queue
  ) && ps_qd == $past(
      picked_qd
  ))
  else $error("packet start does not follow the pick");

  a_ps_only_after_pick :
  assert property (@(posedge clk) disable iff (!rst_n) ps_valid |-> $past(pick_valid))
  else $error("packet start without a pick");

  a_head_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
      ha_valid |-> {1'b0, ha_queue} < QUEUE_COUNT && q_inflight[ha_queue] &&
      (!pf_pending[ha_queue] || pf_discard[ha_queue]))
  else $error("head advance for queue %0d that does not await one", ha_queue);

  a_flush_drop_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(evt_q_flush_drop))
  else $error("more than one flush drop event in a cycle");

  // ==========================================================================
  // Drop mode and flush
  // ==========================================================================
  a_pick_dropmode :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && {1'b0, pick_queue} < QUEUE_COUNT |->
      !q_dropmode[pick_queue] && !q_flush_pending[pick_queue])
  else $error("pick of queue %0d in drop mode", pick_queue);

  a_flush_pending_dropmode :
  assert property (@(posedge clk) disable iff (!rst_n) (q_flush_pending & ~q_dropmode) == '0)
  else $error("flush pending outside drop mode");

  a_flush_release :
  assert property (@(posedge clk) disable iff (!rst_n) |det_grant |=> erf_valid && m_det_valid)
  else $error("detached list without its egress release");

  a_det_count_zero :
  assert property (@(posedge clk) disable iff (!rst_n) m_det_valid |-> m_det_count != '0)
  else $error("detached list with a count of zero");

  // ==========================================================================
  // Per-queue invariants
  // ==========================================================================
  genvar q;
  generate
    for (q = 0; q < NUM_QUEUES; q = q + 1) begin : g_queue
      int packets, cells, bytes, head_len;
      assign packets  = int'(pkt_count[q*CNT_W+:CNT_W]);
      assign cells    = int'(cell_count[q*CNT_W+:CNT_W]);
      assign bytes    = int'(byte_count[q*QBYTES_W+:QBYTES_W]);
      assign head_len = int'(head_qd[q*QD_W+QD_LEN_LSB+:`RP_LEN_W]);
      wire pick_hit = pick_valid && pick_queue == GQ_W'(q) && q_head_valid[q];

      a_status_nonempty :
      assert property (@(posedge clk) disable iff (!rst_n) q_head_valid[q] |-> q_nonempty[q])
      else $error("queue %0d head valid while empty", q);

      a_empty_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          packets == 0 |-> !head_valid[q] && !q_inflight[q] && !next_valid[q] &&
          (!pf_pending[q] || pf_discard[q]))
      else $error("queue %0d holds state with a packet count of zero", q);

      a_empty_counts :
      assert property (@(posedge clk) disable iff (!rst_n)
          (packets == 0) == (cells == 0) && (packets == 0) == (bytes == 0))
      else $error("queue %0d counts disagree on emptiness", q);

      a_multi_flag :
      assert property (@(posedge clk) disable iff (!rst_n) count_multi[q] == (packets >= 2))
      else $error("queue %0d two-packet flag is %0b with %0d packets", q, count_multi[q], packets);

      a_count_bounds :
      assert property (@(posedge clk) disable iff (!rst_n)
          packets <= NUM_CELLS && cells >= packets &&
          cells <= `RP_MAX_CELLS * packets && bytes <= `RP_MAX_LEN * packets)
      else $error("queue %0d count out of range (underflow)", q);

      a_pop_covered :
      assert property (@(posedge clk) disable iff (!rst_n)
          pick_hit |-> packets != 0 && bytes >= head_len &&
          cells >= ((head_len + `RP_CELL_BYTES - 1) >> `RP_CELL_SHIFT))
      else $error("queue %0d pick would underflow its counts", q);

      a_next_needs_head :
      assert property (@(posedge clk) disable iff (!rst_n)
          next_valid[q] |-> head_valid[q] || q_inflight[q])
      else $error("queue %0d next QD without a head", q);

      a_head_or_inflight :
      assert property (@(posedge clk) disable iff (!rst_n) !(head_valid[q] && q_inflight[q]))
      else $error("queue %0d both holds a head and awaits one", q);

      // A waiting link write was presented before drop mode and still links.
      // The count of the previous cycle is kept in a register, because
      // $past of this int is misread by Verilator.
      int packets_before;
      always_ff @(posedge clk) packets_before <= packets;

      a_flush_no_append :
      assert property (@(posedge clk) disable iff (!rst_n)
          q_flush_pending[q] && !app_wait_dec_reg[q] |=> packets <= packets_before)
      else $error("queue %0d took an append while its flush was pending", q);

      a_flush_leaves_empty :
      assert property (@(posedge clk) disable iff (!rst_n)
          det_grant[q] |=> packets == 0 && !q_nonempty[q] && !q_head_valid[q] && !q_inflight[q])
      else $error("queue %0d not empty after its list was detached", q);

      a_drop_mode_no_head :
      assert property (@(posedge clk) disable iff (!rst_n) q_flush_pending[q] |-> !q_head_valid[q])
      else $error("queue %0d shows a head while its flush is pending", q);

      // Every flushed entry and every drop-mode append owes one drop event
      int owed;
      int owed_here;
      assign owed_here = ((drop_queue_reg == GQ_W'(q)) ? int'(drop_left_reg) : 0) +
          (evt_q_flush_drop[q] ? 1 : 0);

      always_ff @(posedge clk)
        if (!rst_n) owed <= 0;
        else
          owed <= owed + (det_grant[q] ? packets : 0) +
              ((app_drop_fire && s_app_queue == GQ_W'(q)) ? 1 : 0) - (evt_q_flush_drop[q] ? 1 : 0);

      a_drop_events :
      assert property (@(posedge clk) disable iff (!rst_n) owed == owed_here)
      else $error("queue %0d owes %0d drop events, %0d pending", q, owed, owed_here);

      a_prefetch_unneeded :
      assert property (@(posedge clk) disable iff (!rst_n)
          pf_pending[q] && !pf_discard[q] && !q_inflight[q] |-> !next_valid[q] && packets >= 2)
      else $error("queue %0d prefetch in flight while its result is known", q);
    end
  endgenerate

endmodule

bind rp_qmgr rp_qmgr_chk #(
    .NUM_PORTS      (NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT),
    .CLASS_GROUPS   (CLASS_GROUPS),
    .NUM_CELLS      (NUM_CELLS),
    .COPY_ENTRIES   (COPY_ENTRIES)
) u_chk (
    .*,
    .rsp_tag_valid_reg(u_prefetch.rsp_tag_valid_reg),
    .rsp_tag_copy_reg (u_prefetch.rsp_tag_copy_reg),
    .drop_queue_reg   (u_flush.drop_queue_reg),
    .drop_left_reg    (u_flush.drop_left_reg)
);
