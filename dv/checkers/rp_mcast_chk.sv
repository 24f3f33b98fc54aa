// ============================================================================
// rp_mcast_chk.sv : multicast unit assertions
// ============================================================================
`include "rp_tm_defs.vh"

module rp_mcast_chk #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    clk,
    rst_n,
    s_pkt_valid,
    s_pkt_ready,
    s_pkt_id,
    s_pkt_last,
    s_pkt_len,
    s_pkt_port,
    s_pkt_pg,
    s_pkt_dest,
    s_pkt_mark,
    s_pkt_queue,
    m_app_valid,
    m_app_ready,
    m_app_queue,
    m_app_qd,
    m_app_tail,
    m_dsc_valid,
    m_dsc_ready,
    m_dsc_id,
    m_dsc_count,
    s_ctw_valid,
    s_ctw_ready,
    s_ctw_copy,
    s_ctw_qd,
    s_cpf_valid,
    s_cpf_ready,
    s_cpf_copy,
    s_cpf_rsp_valid,
    s_cpf_rsp_qd,
    s_crd_valid,
    s_crd_ready,
    s_crd_copy,
    s_crd_rsp_valid,
    s_crd_rsp_id,
    s_crd_rsp_qd,
    cpfree_valid,
    cpfree_copy,
    s_wcr_valid,
    s_wcr_ready,
    s_wcr_copy,
    s_wcr_rsp_valid,
    s_wcr_rsp_id,
    s_wcr_rsp_qd,
    wcfree_valid,
    wcfree_copy,
    cprel_count,
    alloc_fire,
    first_copy,
    alloc_bank,
    new_copy,
    src_id,
    ent_go,
    ent_bank,
    bank_has,
    free_total
);

  // Shared width table, not every entry is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire s_pkt_valid;
  input wire s_pkt_ready;
  input wire [CELL_W-1:0] s_pkt_id;
  input wire [CELL_W-1:0] s_pkt_last;
  input wire [`RP_LEN_W-1:0] s_pkt_len;
  input wire [PORT_W-1:0] s_pkt_port;
  input wire [`RP_PG_W-1:0] s_pkt_pg;
  input wire [NUM_PORTS-1:0] s_pkt_dest;
  input wire [NUM_PORTS-1:0] s_pkt_mark;
  input wire [QID_W-1:0] s_pkt_queue;
  input wire m_app_valid;
  input wire m_app_ready;
  input wire [GQ_W-1:0] m_app_queue;
  input wire [QD_W-1:0] m_app_qd;
  input wire [ID_W-1:0] m_app_tail;
  input wire m_dsc_valid;
  input wire m_dsc_ready;
  input wire [CELL_W-1:0] m_dsc_id;
  input wire [REFCNT_W-1:0] m_dsc_count;
  input wire s_ctw_valid;
  input wire s_ctw_ready;
  input wire [COPY_W-1:0] s_ctw_copy;
  input wire [QD_W-1:0] s_ctw_qd;
  input wire s_cpf_valid;
  input wire s_cpf_ready;
  input wire [COPY_W-1:0] s_cpf_copy;
  input wire s_cpf_rsp_valid;
  input wire [QD_W-1:0] s_cpf_rsp_qd;
  input wire s_crd_valid;
  input wire s_crd_ready;
  input wire [COPY_W-1:0] s_crd_copy;
  input wire s_crd_rsp_valid;
  input wire [CELL_W-1:0] s_crd_rsp_id;
  input wire [QD_W-1:0] s_crd_rsp_qd;
  input wire cpfree_valid;
  input wire [COPY_W-1:0] cpfree_copy;
  input wire s_wcr_valid;
  input wire s_wcr_ready;
  input wire [COPY_W-1:0] s_wcr_copy;
  input wire s_wcr_rsp_valid;
  input wire [CELL_W-1:0] s_wcr_rsp_id;
  input wire [QD_W-1:0] s_wcr_rsp_qd;
  input wire wcfree_valid;
  input wire [COPY_W-1:0] wcfree_copy;
  input wire [1:0] cprel_count;
  input wire alloc_fire;
  input wire first_copy;
  input wire alloc_bank;
  input wire [COPY_W-1:0] new_copy;
  input wire [CELL_W-1:0] src_id;
  input wire ent_go;
  input wire ent_bank;
  input wire [1:0] bank_has;
  input wire [COPY_W:0] free_total;

  import rp_chk_pkg::*;

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  a_app_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(
      m_app_valid, m_app_ready, {m_app_queue, m_app_qd, m_app_tail}
  ))
  else $error("rp_mcast: append changed before its handshake");

  a_pkt_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(
      s_pkt_valid, s_pkt_ready, {s_pkt_id, s_pkt_last, s_pkt_dest}
  ))
  else $error("rp_mcast: completed packet changed before its handshake");

  a_ctw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(
      s_ctw_valid, s_ctw_ready, {s_ctw_copy, s_ctw_qd}
  ))
  else $error("rp_mcast: copy link write changed before its handshake");

  a_cpf_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(s_cpf_valid, s_cpf_ready, s_cpf_copy))
  else $error("rp_mcast: copy prefetch changed before its handshake");

  a_crd_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(s_crd_valid, s_crd_ready, s_crd_copy))
  else $error("rp_mcast: copy read changed before its handshake");

  a_wcr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(s_wcr_valid, s_wcr_ready, s_wcr_copy))
  else $error("rp_mcast: walker copy read changed before its handshake");

  wire cpf_take = s_cpf_valid && s_cpf_ready;
  wire crd_take = s_crd_valid && s_crd_ready;
  wire wcr_take = s_wcr_valid && s_wcr_ready;

  a_cpf_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) p_answer(cpf_take, s_cpf_rsp_valid))
  else $error("rp_mcast: copy prefetch not answered after two cycles");

  a_cpf_rsp_only :
  assert property (@(posedge clk) disable iff (!rst_n) p_asked(cpf_take, s_cpf_rsp_valid))
  else $error("rp_mcast: copy prefetch answer without a request");

  a_crd_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) p_answer(crd_take, s_crd_rsp_valid))
  else $error("rp_mcast: copy read not answered after two cycles");

  a_crd_rsp_only :
  assert property (@(posedge clk) disable iff (!rst_n) p_asked(crd_take, s_crd_rsp_valid))
  else $error("rp_mcast: copy read answer without a request");

  a_wcr_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) p_answer(wcr_take, s_wcr_rsp_valid))
  else $error("rp_mcast: walker copy read not answered after two cycles");

  a_wcr_rsp_only :
  assert property (@(posedge clk) disable iff (!rst_n) p_asked(wcr_take, s_wcr_rsp_valid))
  else $error("rp_mcast: walker copy read answer without a request");

  a_one_entry_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(crd_take && wcr_take))
  else $error("rp_mcast: two copy RAM reads in one cycle");

  // ==========================================================================
  // Descriptor, copy link writes and copy RAM banks
  // ==========================================================================
  a_ctw_taken :
  assert property (@(posedge clk) disable iff (!rst_n) s_ctw_valid |-> s_ctw_ready)
  else $error("rp_mcast: copy link write waited");

  a_dsc_taken :
  assert property (@(posedge clk) disable iff (!rst_n) m_dsc_valid |-> m_dsc_ready)
  else $error("rp_mcast: descriptor write waited");

  a_dsc_with_copy :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(m_dsc_valid) |-> $past(first_copy))
  else $error("rp_mcast: descriptor written without its first copy");

  a_bank_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (alloc_fire && ent_go) |-> (alloc_bank != ent_bank))
  else $error("rp_mcast: new copy written into the bank being read");

  a_alloc_has :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> bank_has[alloc_bank])
  else $error("rp_mcast: copy taken from an empty bank");

  // One release count per copy free of the previous cycle. After a reset of
  // one cycle cprel_want holds a free from before it, so the first cycle
  // after a reset is left out.
  logic [1:0] cprel_want;
  logic       first_cycle;
  always @(posedge clk) cprel_want <= 2'(cpfree_valid) + 2'(wcfree_valid);
  always @(posedge clk) first_cycle <= !rst_n;

  a_cprel :
  assert property (@(posedge clk) disable iff (!rst_n) !first_cycle |-> cprel_count == cprel_want)
  else $error("rp_mcast: copy release count %0d, expected %0d", cprel_count, cprel_want);

  // ==========================================================================
  // Copy ownership and contents
  // ==========================================================================
  // Each copy in use has the packet it was made for and the last successor
  // written for it. A read answers with the state before its request cycle's
  // writes.
  typedef struct packed {
    logic [GQ_W-1:0] gq;
    logic [QD_W-1:0] qd;
    logic [ID_W-1:0] tail;
  } append_t;

  bit                   owned         [COPY_ENTRIES];
  logic    [CELL_W-1:0] packet_of     [COPY_ENTRIES];
  bit                   linked        [COPY_ENTRIES];
  logic    [  QD_W-1:0] link_of       [COPY_ENTRIES];
  int                   owned_count;

  // Expected answers, two stages deep
  bit      [       1:0] ent_pipe_v;
  logic    [CELL_W-1:0] ent_pipe_id   [           2];
  bit      [       1:0] ent_pipe_link;
  logic    [  QD_W-1:0] ent_pipe_qd   [           2];
  bit      [       1:0] pf_pipe_v;
  bit      [       1:0] pf_pipe_link;
  logic    [  QD_W-1:0] pf_pipe_qd    [           2];

  append_t              expected      [           $];
  int                   dest_total;

  function automatic append_t entry_of(int port, bit copy);
    append_t e;
    e                           = '0;
    e.gq                        = GQ_W'(port * QUEUES_PER_PORT + int'(s_pkt_queue));
    e.qd[QD_MARK_BIT]           = s_pkt_mark[port];
    e.qd[QD_PG_LSB+:`RP_PG_W]   = s_pkt_pg;
    e.qd[QD_PORT_LSB+:PORT_W]   = s_pkt_port;
    e.qd[QD_LEN_LSB+:`RP_LEN_W] = s_pkt_len;
    e.qd[QD_COPY_BIT]           = copy;
    if (!copy) begin
      e.qd[QD_ID_LSB+:CELL_W] = s_pkt_id;
      e.tail[CELL_W-1:0]      = s_pkt_last;
    end
    return e;
  endfunction

  // The models update in place within the cycle, so they use blocking
  // assignments on purpose.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < COPY_ENTRIES; i++) begin
        owned[i]  = 0;
        linked[i] = 0;
      end
      owned_count = 0;
      ent_pipe_v  = 0;
      pf_pipe_v   = 0;
      expected.delete();
    end else begin

      // answers of reads made two cycles ago
      if (ent_pipe_v[1]) begin
        automatic bit is_wcr = s_wcr_rsp_valid;
        automatic logic [CELL_W-1:0] id = is_wcr ? s_wcr_rsp_id : s_crd_rsp_id;
        automatic logic [QD_W-1:0] qd = is_wcr ? s_wcr_rsp_qd : s_crd_rsp_qd;
        assert (id == ent_pipe_id[1])
        else $error("rp_mcast: copy read gave packet %0d, expected %0d", id, ent_pipe_id[1]);
        if (ent_pipe_link[1]) begin
          assert (qd == ent_pipe_qd[1])
          else $error("rp_mcast: copy read gave successor %h, expected %h", qd, ent_pipe_qd[1]);
        end
      end
      if (pf_pipe_v[1] && pf_pipe_link[1]) begin
        assert (s_cpf_rsp_qd == pf_pipe_qd[1])
        else $error("rp_mcast: copy prefetch gave %h, expected %h", s_cpf_rsp_qd, pf_pipe_qd[1]);
      end

      // reads of this cycle
      ent_pipe_v     = {ent_pipe_v[0], crd_take || wcr_take};
      ent_pipe_link  = {ent_pipe_link[0], 1'b0};
      ent_pipe_id[1] = ent_pipe_id[0];
      ent_pipe_qd[1] = ent_pipe_qd[0];
      pf_pipe_v      = {pf_pipe_v[0], cpf_take};
      pf_pipe_link   = {pf_pipe_link[0], 1'b0};
      pf_pipe_qd[1]  = pf_pipe_qd[0];
      if (crd_take || wcr_take) begin
        automatic int copy = wcr_take ? int'(s_wcr_copy) : int'(s_crd_copy);
        assert (owned[copy])
        else $error("rp_mcast: copy %0d read while free", copy);
        ent_pipe_id[0]   = packet_of[copy];
        ent_pipe_link[0] = linked[copy];
        ent_pipe_qd[0]   = link_of[copy];
      end
      if (cpf_take) begin
        pf_pipe_link[0] = linked[s_cpf_copy];
        pf_pipe_qd[0]   = link_of[s_cpf_copy];
      end

      // successor writes
      if (s_ctw_valid && s_ctw_ready) begin
        assert (owned[s_ctw_copy])
        else $error("rp_mcast: successor written for free copy %0d", s_ctw_copy);
        linked[s_ctw_copy]  = 1;
        link_of[s_ctw_copy] = s_ctw_qd;
      end

      // free counts are registers, so they trail the events of this cycle
      assert (owned_count + int'(free_total) == COPY_ENTRIES)
      else $error("rp_mcast: %0d copies in use but %0d free", owned_count, free_total);

      // frees, then new copies
      if (cpfree_valid) begin
        assert (owned[cpfree_copy])
        else $error("rp_mcast: copy %0d freed while free", cpfree_copy);
        owned[cpfree_copy] = 0;
        owned_count--;
      end
      if (wcfree_valid) begin
        assert (owned[wcfree_copy])
        else $error("rp_mcast: walker freed copy %0d while free", wcfree_copy);
        owned[wcfree_copy] = 0;
        owned_count--;
      end
      if (alloc_fire) begin
        assert (!owned[new_copy])
        else $error("rp_mcast: copy %0d handed out twice", new_copy);
        owned[new_copy]     = 1;
        linked[new_copy]    = 0;
        packet_of[new_copy] = src_id;
        owned_count++;
      end

      // appends in packet order, copies by ascending port
      if (m_app_valid && m_app_ready) begin
        automatic append_t seen = '{gq: m_app_queue, qd: m_app_qd, tail: m_app_tail};
        if (expected.size() == 0) begin
          $error("rp_mcast: append with no packet taken");
        end else begin
          automatic append_t want = expected.pop_front();
          if (m_app_qd[QD_COPY_BIT]) begin
            assert (m_app_tail == m_app_qd[QD_ID_LSB+:ID_W])
            else $error("rp_mcast: copy append with tail %0d", m_app_tail);
            assert (owned[m_app_tail[COPY_W-1:0]])
            else $error("rp_mcast: append of free copy %0d", m_app_tail);
            seen.qd[QD_ID_LSB+:ID_W] = '0;
            seen.tail = '0;
          end
          assert (seen === want)
          else $error("rp_mcast: append %h differs from %h", seen, want);
        end
      end
      if (s_pkt_valid && s_pkt_ready) begin
        dest_total = $countones(s_pkt_dest);
        assert (dest_total != 0)
        else $error("rp_mcast: packet with no destination");
        for (int p = 0; p < NUM_PORTS; p++)
        if (s_pkt_dest[p]) expected.push_back(entry_of(p, dest_total > 1));
      end

      // descriptor of a multicast packet
      if (m_dsc_valid && m_dsc_ready) begin
        assert (int'(m_dsc_count) >= 2)
        else $error("rp_mcast: descriptor with count %0d", m_dsc_count);
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Descriptor count and packet against the accepted packet
  logic [REFCNT_W-1:0] want_count;
  logic [  CELL_W-1:0] want_id;
  bit                  want_dsc;

  always @(posedge clk) begin
    if (!rst_n) want_dsc <= 0;
    else if (s_pkt_valid && s_pkt_ready && $countones(s_pkt_dest) > 1) begin
      want_dsc   <= 1;
      want_count <= REFCNT_W'($countones(s_pkt_dest));
      want_id    <= s_pkt_id;
    end else if (m_dsc_valid && m_dsc_ready) want_dsc <= 0;
  end

  a_dsc_content :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_dsc_valid |-> want_dsc && m_dsc_count == want_count && m_dsc_id == want_id)
  else $error("rp_mcast: descriptor of packet %0d with count %0d is wrong", m_dsc_id, m_dsc_count);

endmodule

bind rp_mcast rp_mcast_chk #(
    .NUM_PORTS      (NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT),
    .CLASS_GROUPS   (CLASS_GROUPS),
    .NUM_CELLS      (NUM_CELLS),
    .COPY_ENTRIES   (COPY_ENTRIES)
) u_chk (.*);
