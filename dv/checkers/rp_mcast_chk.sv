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
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         s_pkt_valid,
    input logic                                         s_pkt_ready,
    input logic [                $clog2(NUM_CELLS)-1:0] s_pkt_id,
    input logic [                $clog2(NUM_CELLS)-1:0] s_pkt_last,
    input logic [                        `RP_LEN_W-1:0] s_pkt_len,
    input logic [                $clog2(NUM_PORTS)-1:0] s_pkt_port,
    input logic [                         `RP_PG_W-1:0] s_pkt_pg,
    input logic [                        NUM_PORTS-1:0] s_pkt_dest,
    input logic [                        NUM_PORTS-1:0] s_pkt_mark,
    input logic [          $clog2(QUEUES_PER_PORT)-1:0] s_pkt_queue,
    input logic                                         m_app_valid,
    input logic                                         m_app_ready,
    input logic [$clog2(NUM_PORTS*QUEUES_PER_PORT)-1:0] m_app_queue,
    input logic [                                 63:0] m_app_qd,
    input logic [                                 31:0] m_app_tail,
    input logic                                         m_dsc_valid,
    input logic                                         s_ctw_valid,
    input logic                                         s_cpf_valid,
    input logic                                         s_crd_valid,
    input logic                                         s_wcr_valid,
    input logic                                         cpfree_valid,
    input logic                                         wcfree_valid
);

  // Shared width table, not every entry is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Append handshake
  // ==========================================================================
  a_app_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_app_valid && !m_app_ready |=> m_app_valid)
  else $error("rp_mcast: m_app_valid dropped before ready");

  a_app_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_app_valid && !m_app_ready |=> $stable(
      m_app_queue
  ) && $stable(
      m_app_qd[QD_W-1:0]
  ) && $stable(
      m_app_tail[ID_W-1:0]
  ))
  else $error("rp_mcast: append payload changed before ready");

  // ==========================================================================
  // Copies are not created
  // ==========================================================================
  a_pkt_single :
  assert property (@(posedge clk) disable iff (!rst_n) s_pkt_valid |-> $onehot(s_pkt_dest))
  else
    $error(
        "rp_mcast: packet with %0d destinations, multicast copies are not built",
        $countones(
            s_pkt_dest
        )
    );

  a_copy_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(m_dsc_valid || s_ctw_valid || s_cpf_valid || s_crd_valid || s_wcr_valid ||
        cpfree_valid || wcfree_valid))
  else $error("rp_mcast: copy channel active with no copy entries");

  // ==========================================================================
  // Order and content of appends
  // ==========================================================================
  typedef struct packed {
    logic [GQ_W-1:0] queue;
    logic [QD_W-1:0] qd;
    logic [ID_W-1:0] tail;
  } append_t;

  append_t expected   [$];
  append_t incoming;
  append_t outgoing;
  int      port_index;

  always_comb begin
    port_index = 0;
    for (int p = 0; p < NUM_PORTS; p++) if (s_pkt_dest[p]) port_index = p;
    incoming                           = '0;
    incoming.queue                     = GQ_W'(port_index * QUEUES_PER_PORT + int'(s_pkt_queue));
    incoming.qd[QD_MARK_BIT]           = s_pkt_mark[port_index];
    incoming.qd[QD_PG_LSB+:`RP_PG_W]   = s_pkt_pg;
    incoming.qd[QD_PORT_LSB+:PORT_W]   = s_pkt_port;
    incoming.qd[QD_LEN_LSB+:`RP_LEN_W] = s_pkt_len;
    incoming.qd[QD_ID_LSB+:CELL_W]     = s_pkt_id;
    incoming.tail[CELL_W-1:0]          = s_pkt_last;
    outgoing.queue                     = m_app_queue;
    outgoing.qd                        = m_app_qd[QD_W-1:0];
    outgoing.tail                      = m_app_tail[ID_W-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (m_app_valid && m_app_ready) begin
        if (expected.size() == 0) begin
          $error("rp_mcast: append with no packet taken");
        end else begin
          if (expected[0] !== outgoing)
            $error("rp_mcast: append %h differs from packet %h", outgoing, expected[0]);
          void'(expected.pop_front());
        end
      end
      if (s_pkt_valid && s_pkt_ready) expected.push_back(incoming);
    end
  end

endmodule

bind rp_mcast rp_mcast_chk #(
    .NUM_PORTS      (NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT),
    .CLASS_GROUPS   (CLASS_GROUPS),
    .NUM_CELLS      (NUM_CELLS),
    .COPY_ENTRIES   (COPY_ENTRIES)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_pkt_valid (s_pkt_valid),
    .s_pkt_ready (s_pkt_ready),
    .s_pkt_id    (s_pkt_id),
    .s_pkt_last  (s_pkt_last),
    .s_pkt_len   (s_pkt_len),
    .s_pkt_port  (s_pkt_port),
    .s_pkt_pg    (s_pkt_pg),
    .s_pkt_dest  (s_pkt_dest),
    .s_pkt_mark  (s_pkt_mark),
    .s_pkt_queue (s_pkt_queue),
    .m_app_valid (m_app_valid),
    .m_app_ready (m_app_ready),
    .m_app_queue (m_app_queue),
    .m_app_qd    (64'(m_app_qd)),
    .m_app_tail  (32'(m_app_tail)),
    .m_dsc_valid (m_dsc_valid),
    .s_ctw_valid (s_ctw_valid),
    .s_cpf_valid (s_cpf_valid),
    .s_crd_valid (s_crd_valid),
    .s_wcr_valid (s_wcr_valid),
    .cpfree_valid(cpfree_valid),
    .wcfree_valid(wcfree_valid)
);
