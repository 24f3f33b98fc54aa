// ============================================================================
// rp_qmgr_cover.sv : queue manager cover points
// ============================================================================

`include "rp_tm_defs.vh"

module rp_qmgr_cover #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096,
    parameter QD_BITS         = 38
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         s_app_valid,
    input logic                                         s_app_ready,
    input logic [$clog2(NUM_PORTS*QUEUES_PER_PORT)-1:0] s_app_queue,
    input logic                                         pick_valid,
    input logic [$clog2(NUM_PORTS*QUEUES_PER_PORT)-1:0] pick_queue,
    input logic                                         m_det_valid,
    input logic                                         m_det_ready,
    input logic [                          QD_BITS-1:0] m_det_qd,
    input logic [                  $clog2(NUM_CELLS):0] m_det_count,
    input logic [        NUM_PORTS*QUEUES_PER_PORT-1:0] q_dropmode,
    input logic [        NUM_PORTS*QUEUES_PER_PORT-1:0] q_inflight,
    input logic [        NUM_PORTS*QUEUES_PER_PORT-1:0] q_flush_pending,
    input logic                                         m_lpf_valid,
    input logic                                         m_lpf_ready,
    input logic [                $clog2(NUM_CELLS)-1:0] m_lpf_cell,
    input logic                                         m_ltw_valid,
    input logic                                         m_ltw_ready,
    input logic [                $clog2(NUM_CELLS)-1:0] m_ltw_cell
);

  // Shared width table, not every entry is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  logic append;
  logic detach;

  assign append = s_app_valid && s_app_ready;
  assign detach = m_det_valid && m_det_ready;

  cp_append_pick_same_queue :
  cover property (@(posedge clk) disable iff (!rst_n)
      append && pick_valid && pick_queue == s_app_queue)
    rp_cover_pkg::hit("cp_append_pick_same_queue");

  cp_append_to_inflight :
  cover property (@(posedge clk) disable iff (!rst_n) append && q_inflight[s_app_queue])
    rp_cover_pkg::hit("cp_append_to_inflight");

  // ==========================================================================
  // Prefetch against the tail link write
  // ==========================================================================
  // A prefetch answers with the word as it was before its handshake, so a
  // tail link write of the same word in that cycle or the next one is missed.
  logic                         prefetch_before;
  logic [$clog2(NUM_CELLS)-1:0] prefetch_cell;
  logic                         prefetch_now;

  assign prefetch_now = m_lpf_valid && m_lpf_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) prefetch_before <= 1'b0;
    else prefetch_before <= prefetch_now;
    prefetch_cell <= m_lpf_cell;
  end

  cp_prefetch_meets_tail_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_ltw_valid && m_ltw_ready && (prefetch_now && m_lpf_cell == m_ltw_cell ||
      prefetch_before && prefetch_cell == m_ltw_cell))
    rp_cover_pkg::hit("cp_prefetch_meets_tail_write");

  // ==========================================================================
  // Flush
  // ==========================================================================
  cp_drop_flush :
  cover property (@(posedge clk) disable iff (!rst_n) detach && m_det_count >= 2)
    rp_cover_pkg::hit("cp_drop_flush");

  cp_flush_copy_head :
  cover property (@(posedge clk) disable iff (!rst_n) detach && m_det_qd[QD_COPY_BIT])
    rp_cover_pkg::hit("cp_flush_copy_head");

  cp_drop_dropmode_append :
  cover property (@(posedge clk) disable iff (!rst_n) append && q_dropmode[s_app_queue])
    rp_cover_pkg::hit("cp_drop_dropmode_append");

  cp_flush_waits_inflight :
  cover property (@(posedge clk) disable iff (!rst_n) (q_flush_pending & q_inflight) != '0)
    rp_cover_pkg::hit("cp_flush_waits_inflight");

endmodule

bind rp_qmgr rp_qmgr_cover #(
    .NUM_PORTS      (NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT),
    .CLASS_GROUPS   (CLASS_GROUPS),
    .NUM_CELLS      (NUM_CELLS),
    .COPY_ENTRIES   (COPY_ENTRIES),
    .QD_BITS        (QD_W)
) u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_app_valid    (s_app_valid),
    .s_app_ready    (s_app_ready),
    .s_app_queue    (s_app_queue),
    .pick_valid     (pick_valid),
    .pick_queue     (pick_queue),
    .m_det_valid    (m_det_valid),
    .m_det_ready    (m_det_ready),
    .m_det_qd       (m_det_qd),
    .m_det_count    (m_det_count),
    .q_dropmode     (q_dropmode),
    .q_inflight     (q_inflight),
    .q_flush_pending(q_flush_pending),
    .m_lpf_valid    (m_lpf_valid),
    .m_lpf_ready    (m_lpf_ready),
    .m_lpf_cell     (m_lpf_cell),
    .m_ltw_valid    (m_ltw_valid),
    .m_ltw_ready    (m_ltw_ready),
    .m_ltw_cell     (m_ltw_cell)
);
