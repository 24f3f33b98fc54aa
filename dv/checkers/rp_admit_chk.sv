// ============================================================================
// rp_admit_chk.sv : admission unit assertions
// ============================================================================
`include "rp_tm_defs.vh"

module rp_admit_chk #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic                                                    s_enq_valid,
    input logic                                                    s_enq_ready,
    input logic [                                   `RP_LEN_W-1:0] s_enq_length,
    input logic [                           $clog2(NUM_PORTS)-1:0] s_enq_port,
    input logic [                                  `RP_PRIO_W-1:0] s_enq_prio,
    input logic [                      (1<<$clog2(NUM_PORTS))-1:0] s_enq_dest,
    input logic [                              `RP_QUEUE_IN_W-1:0] s_enq_queue,
    input logic                                                    m_dec_valid,
    input logic                                                    m_dec_ready,
    input logic                                                    m_dec_drop,
    input logic [                                 `RP_NCELL_W-1:0] m_dec_ncells,
    input logic [                                   `RP_LEN_W-1:0] m_dec_len,
    input logic [                           $clog2(NUM_PORTS)-1:0] m_dec_port,
    input logic [                                    `RP_PG_W-1:0] m_dec_pg,
    input logic [                                   NUM_PORTS-1:0] m_dec_dest,
    input logic [                                   NUM_PORTS-1:0] m_dec_mark,
    input logic [                     $clog2(QUEUES_PER_PORT)-1:0] m_dec_queue,
    input logic [                      NUM_PORTS*`RP_NUM_PRIO-1:0] xoff_level,
    input logic [                                `RP_NUM_PRIO-1:0] cfg_lossless_mask,
    input logic [NUM_PORTS*`RP_NUM_PRIO*($clog2(NUM_CELLS)+1)-1:0] hdrm_used
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FIFO_N = 8;
  localparam FIFO_W = $clog2(FIFO_N);

  import rp_chk_pkg::*;

  // ==========================================================================
  // Request handshake
  // ==========================================================================
  a_enq_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(
      s_enq_valid, s_enq_ready, {s_enq_length, s_enq_port, s_enq_prio, s_enq_dest, s_enq_queue}
  ))
  else $error("rp_admit: s_enq dropped or changed before ready");

  // ==========================================================================
  // Decision handshake
  // ==========================================================================
  a_dec_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(
      m_dec_valid,
      m_dec_ready,
      {
        m_dec_drop,
        m_dec_ncells,
        m_dec_len,
        m_dec_port,
        m_dec_pg,
        m_dec_dest,
        m_dec_mark,
        m_dec_queue
      }
  ))
  else $error("rp_admit: m_dec dropped or changed before ready");

  a_drop_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dec_valid && m_dec_drop |-> m_dec_dest == '0 && m_dec_mark == '0)
  else $error("rp_admit: dropped decision with destinations");

  a_admit_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dec_valid && !m_dec_drop |-> m_dec_dest != '0)
  else $error("rp_admit: admitted decision without destinations");

  a_mark_subset :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dec_valid |-> (m_dec_mark & ~m_dec_dest) == '0)
  else $error("rp_admit: mark outside the admitted destinations");

  // ==========================================================================
  // Requests in flight
  // ==========================================================================
  // One decision per request, in request order
  logic [NUM_PORTS-1:0] req_dest [FIFO_N];
  logic [`RP_LEN_W-1:0] req_len  [FIFO_N];
  logic [ FIFO_W-1:0]   wr_ptr;
  logic [ FIFO_W-1:0]   rd_ptr;
  logic [   FIFO_W:0]   in_flight;

  wire enq_fire = s_enq_valid && s_enq_ready;
  wire dec_fire = m_dec_valid && m_dec_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      in_flight <= '0;
    end else begin
      if (enq_fire) begin
        req_dest[wr_ptr] <= s_enq_dest[NUM_PORTS-1:0];
        req_len[wr_ptr]  <= s_enq_length;
        wr_ptr           <= wr_ptr + 1'b1;
      end
      if (dec_fire) rd_ptr <= rd_ptr + 1'b1;
      in_flight <= in_flight + (FIFO_W + 1)'(enq_fire) - (FIFO_W + 1)'(dec_fire);
    end
  end

  a_no_orphan :
  assert property (@(posedge clk) disable iff (!rst_n) m_dec_valid |-> in_flight != '0)
  else $error("rp_admit: decision without a request");

  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight < FIFO_N)
  else $error("rp_admit: more requests in flight than the pipeline holds");

  a_dest_subset :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_fire |-> (m_dec_dest & ~req_dest[rd_ptr]) == '0)
  else $error("rp_admit: destination outside the request bitmap");

  a_len_echo :
  assert property (@(posedge clk) disable iff (!rst_n) dec_fire |-> m_dec_len == req_len[rd_ptr])
  else $error("rp_admit: decision out of request order");

  // ==========================================================================
  // XOFF
  // ==========================================================================
  for (genvar g = 0; g < NUM_PG; g++) begin : g_grp
    a_xoff_lossless :
    assert property (@(posedge clk) disable iff (!rst_n) xoff_level[g] |-> $past(
        cfg_lossless_mask[g%`RP_NUM_PRIO]
    ))
    else $error("rp_admit: XOFF on lossy group %0d", g);

    a_xoff_headroom :
    assert property (@(posedge clk) disable iff (!rst_n)
        cfg_lossless_mask[g%`RP_NUM_PRIO] && hdrm_used[g*CNT_W+:CNT_W] != '0 |=> xoff_level[g])
    else $error("rp_admit: group %0d holds headroom without XOFF", g);
  end

endmodule

bind rp_admit rp_admit_chk #(
    .NUM_PORTS      (NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT),
    .CLASS_GROUPS   (CLASS_GROUPS),
    .NUM_CELLS      (NUM_CELLS),
    .COPY_ENTRIES   (COPY_ENTRIES)
) u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_enq_valid      (s_enq_valid),
    .s_enq_ready      (s_enq_ready),
    .s_enq_length     (s_enq_length),
    .s_enq_port       (s_enq_port),
    .s_enq_prio       (s_enq_prio),
    .s_enq_dest       (s_enq_dest),
    .s_enq_queue      (s_enq_queue),
    .m_dec_valid      (m_dec_valid),
    .m_dec_ready      (m_dec_ready),
    .m_dec_drop       (m_dec_drop),
    .m_dec_ncells     (m_dec_ncells),
    .m_dec_len        (m_dec_len),
    .m_dec_port       (m_dec_port),
    .m_dec_pg         (m_dec_pg),
    .m_dec_dest       (m_dec_dest),
    .m_dec_mark       (m_dec_mark),
    .m_dec_queue      (m_dec_queue),
    .xoff_level       (xoff_level),
    .cfg_lossless_mask(cfg_lossless_mask),
    .hdrm_used        (hdrm_used)
);
