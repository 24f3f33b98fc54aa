// ============================================================================
// rp_tm_cover.sv : top-level reset and multicast flush cover points
// ============================================================================

`include "rp_tm_defs.vh"

module rp_tm_cover #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 s_enq_valid,
    input logic                                 s_enq_ready,
    input logic                                 m_grant_valid,
    input logic                                 m_grant_ready,
    input logic [        $clog2(NUM_CELLS)-1:0] m_grant_cell,
    input logic                                 m_grant_first,
    input logic                                 m_grant_last,
    input logic                                 m_grant_drop,
    input logic                                 m_deq_valid,
    input logic                                 m_deq_ready,
    input logic [        $clog2(NUM_CELLS)-1:0] m_deq_cell,
    input logic                                 m_deq_first,
    input logic [   NUM_PORTS*`RP_NUM_PRIO-1:0] xoff_tx,
    input logic                                 s_apb_psel,
    input logic [NUM_PORTS*QUEUES_PER_PORT-1:0] q_dropmode,
    input logic [NUM_PORTS*QUEUES_PER_PORT-1:0] evt_q_drop,
    input logic                                 pkt_valid,
    input logic [                NUM_PORTS-1:0] pkt_dest,
    input logic                                 irw_valid,
    input logic                                 wcr_rsp_valid,
    input logic [        $clog2(NUM_CELLS)-1:0] wcr_rsp_id
);

  // Shared width table, not every entry is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RECENT = 8;

  logic grant;

  assign grant = m_grant_valid && m_grant_ready && !m_grant_drop;

  // ==========================================================================
  // State just before a reset
  // ==========================================================================
  // The reset cover points take no disable, and look at the cycle before
  // rst_n fell.
  logic                        rst_n_before;
  logic                        in_grant;
  logic                        deq_before;
  logic                        apb_before;
  logic                        dropmode_before;
  logic                        multicast_before;
  logic                        xoff_before;
  logic [$clog2(RECENT+1)-1:0] since_walk;
  logic [$clog2(RECENT+1)-1:0] since_drop;
  logic                        reset_fell;
  logic                        reset_rose;

  always_ff @(posedge clk) begin
    rst_n_before     <= rst_n;
    deq_before       <= rst_n && m_deq_valid;
    apb_before       <= rst_n && s_apb_psel;
    dropmode_before  <= rst_n && q_dropmode != '0;
    multicast_before <= rst_n && pkt_valid && $countones(pkt_dest) >= 2;
    xoff_before      <= rst_n && xoff_tx != '0;
    if (!rst_n) begin
      in_grant   <= 1'b0;
      since_walk <= RECENT;
      since_drop <= RECENT;
    end else begin
      if (grant) in_grant <= !m_grant_last;
      if (irw_valid || wcr_rsp_valid) since_walk <= '0;
      else if (since_walk != RECENT) since_walk <= since_walk + 1'b1;
      if (evt_q_drop != '0) since_drop <= '0;
      else if (since_drop != RECENT) since_drop <= since_drop + 1'b1;
    end
  end

  assign reset_fell = rst_n_before && !rst_n;
  assign reset_rose = !rst_n_before && rst_n;

  cp_reset_in_grant :
  cover property (@(posedge clk) reset_fell && in_grant) rp_cover_pkg::hit("cp_reset_in_grant");

  cp_reset_in_dequeue :
  cover property (@(posedge clk) reset_fell && deq_before) rp_cover_pkg::hit("cp_reset_in_dequeue");

  cp_reset_in_apb :
  cover property (@(posedge clk) reset_fell && apb_before) rp_cover_pkg::hit("cp_reset_in_apb");

  cp_reset_in_dropmode :
  cover property (@(posedge clk) reset_fell && dropmode_before)
    rp_cover_pkg::hit("cp_reset_in_dropmode");

  cp_reset_in_multicast :
  cover property (@(posedge clk) reset_fell && multicast_before)
    rp_cover_pkg::hit("cp_reset_in_multicast");

  cp_reset_in_walk :
  cover property (@(posedge clk) reset_fell && since_walk != RECENT)
    rp_cover_pkg::hit("cp_reset_in_walk");

  cp_reset_under_drops :
  cover property (@(posedge clk) reset_fell && since_drop != RECENT)
    rp_cover_pkg::hit("cp_reset_under_drops");

  cp_reset_under_xoff :
  cover property (@(posedge clk) reset_fell && xoff_before)
    rp_cover_pkg::hit("cp_reset_under_xoff");

  cp_reset_request_first_cycle :
  cover property (@(posedge clk) reset_rose && s_enq_valid && s_enq_ready)
    rp_cover_pkg::hit("cp_reset_request_first_cycle");

  cp_reset_apb_first_cycle :
  cover property (@(posedge clk) reset_rose && s_apb_psel)
    rp_cover_pkg::hit("cp_reset_apb_first_cycle");

  // ==========================================================================
  // Flushed copies of packets that other ports still send
  // ==========================================================================
  // A packet is marked when the walker reads one of its copies, until its
  // first cell is granted again.
  logic [NUM_CELLS-1:0] walked_packet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walked_packet <= '0;
    end else begin
      if (grant && m_grant_first) walked_packet[m_grant_cell] <= 1'b0;
      if (wcr_rsp_valid) walked_packet[wcr_rsp_id] <= 1'b1;
    end
  end

  cp_flush_shared_copies :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_deq_valid && m_deq_ready && m_deq_first && walked_packet[m_deq_cell])
    rp_cover_pkg::hit("cp_flush_shared_copies");

endmodule

bind rp_tm rp_tm_cover #(
    .NUM_PORTS      (NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT),
    .CLASS_GROUPS   (CLASS_GROUPS),
    .NUM_CELLS      (NUM_CELLS),
    .COPY_ENTRIES   (COPY_ENTRIES)
) u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_enq_valid  (s_enq_valid),
    .s_enq_ready  (s_enq_ready),
    .m_grant_valid(m_grant_valid),
    .m_grant_ready(m_grant_ready),
    .m_grant_cell (m_grant_cell),
    .m_grant_first(m_grant_first),
    .m_grant_last (m_grant_last),
    .m_grant_drop (m_grant_drop),
    .m_deq_valid  (m_deq_valid),
    .m_deq_ready  (m_deq_ready),
    .m_deq_cell   (m_deq_cell),
    .m_deq_first  (m_deq_first),
    .xoff_tx      (xoff_tx),
    .s_apb_psel   (s_apb_psel),
    .q_dropmode   (u_pfcwd.q_dropmode),
    .evt_q_drop   (u_csr.evt_q_drop),
    .pkt_valid    (u_mcast.s_pkt_valid),
    .pkt_dest     (u_mcast.s_pkt_dest),
    .irw_valid    (u_bufmgr.irw_valid),
    .wcr_rsp_valid(u_bufmgr.m_wcr_rsp_valid),
    .wcr_rsp_id   (u_bufmgr.m_wcr_rsp_id)
);
