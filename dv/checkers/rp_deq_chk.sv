// ============================================================================
// rp_deq_chk.sv : bound assertions for rp_deq
// ============================================================================
`include "rp_tm_defs.vh"

module rp_deq_chk #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    clk,
    rst_n,
    ps_valid,
    ps_queue,
    ps_qd,
    ps_need_succ,
    ps_hit,
    ha_valid,
    ha_queue,
    m_lrd_valid,
    m_lrd_ready,
    m_lrd_cell,
    m_lrd_rsp_valid,
    m_lrd_rsp_data,
    m_crd_valid,
    m_crd_ready,
    m_crd_copy,
    m_crd_rsp_valid,
    cfree_valid,
    cfree_cell,
    m_rdec_valid,
    m_rdec_ready,
    m_rdec_id,
    ird_valid,
    m_deq_valid,
    m_deq_ready,
    m_deq_cell,
    m_deq_port,
    m_deq_queue,
    m_deq_first,
    m_deq_last,
    m_deq_bytes,
    m_deq_mark,
    credit_return,
    port_ctx_one,
    port_ctx_two,
    port_credit,
    evt_credit_overflow,
    credit_count,
    pick,
    cand_last,
    copy_done,
    rdec_push_ready,
    cpfree_valid,
    out_copy,
    rd_load,
    rd_grant,
    rd_addr,
    rd_copy
);

  // The shared width list is included whole, so some entries go unused.
  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  import rp_chk_pkg::*;

  input wire clk;
  input wire rst_n;
  input wire ps_valid;
  input wire [GQ_W-1:0] ps_queue;
  input wire [QD_W-1:0] ps_qd;
  input wire ps_need_succ;
  input wire [NUM_PORTS-1:0] ps_hit;
  input wire ha_valid;
  input wire [GQ_W-1:0] ha_queue;
  input wire m_lrd_valid;
  input wire m_lrd_ready;
  input wire [CELL_W-1:0] m_lrd_cell;
  input wire m_lrd_rsp_valid;
  // Only the next-cell field of a link word is followed.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LINK_W-1:0] m_lrd_rsp_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire m_crd_valid;
  input wire m_crd_ready;
  input wire [COPY_W-1:0] m_crd_copy;
  input wire m_crd_rsp_valid;
  input wire cfree_valid;
  input wire [CELL_W-1:0] cfree_cell;
  input wire m_rdec_valid;
  input wire m_rdec_ready;
  input wire [CELL_W-1:0] m_rdec_id;
  input wire ird_valid;
  input wire m_deq_valid;
  input wire m_deq_ready;
  input wire [CELL_W-1:0] m_deq_cell;
  input wire [PORT_W-1:0] m_deq_port;
  input wire [QID_W-1:0] m_deq_queue;
  input wire m_deq_first;
  input wire m_deq_last;
  input wire [`RP_BYTES_W-1:0] m_deq_bytes;
  input wire m_deq_mark;
  input wire [NUM_PORTS-1:0] credit_return;
  input wire [NUM_PORTS-1:0] port_ctx_one;
  input wire [NUM_PORTS-1:0] port_ctx_two;
  input wire [NUM_PORTS-1:0] port_credit;
  input wire [NUM_PORTS-1:0] evt_credit_overflow;
  input wire [NUM_PORTS*`RP_CREDIT_W-1:0] credit_count;
  input wire [NUM_PORTS-1:0] pick;
  input wire [NUM_PORTS-1:0] cand_last;
  input wire copy_done;
  input wire rdec_push_ready;
  input wire cpfree_valid;
  input wire out_copy;
  input wire [2*NUM_PORTS-1:0] rd_load;
  input wire [2*NUM_PORTS-1:0] rd_grant;
  input wire [2*NUM_PORTS*CELL_W-1:0] rd_addr;
  input wire [2*NUM_PORTS-1:0] rd_copy;

  localparam CREDIT_W = `RP_CREDIT_W;
  localparam [CREDIT_W-1:0] CREDIT_MAX = `RP_CREDITS_PER_PORT;
  localparam NUM_CTX = 2 * NUM_PORTS;

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  a_deq_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(
      m_deq_valid,
      m_deq_ready,
      {
        m_deq_cell, m_deq_port, m_deq_queue, m_deq_first, m_deq_last, m_deq_bytes, m_deq_mark
      }
  ))
  else $error("m_deq dropped or changed while stalled");

  a_lrd_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(m_lrd_valid, m_lrd_ready, m_lrd_cell))
  else $error("m_lrd dropped or changed while stalled");

  a_crd_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(m_crd_valid, m_crd_ready, m_crd_copy))
  else $error("m_crd dropped or changed while stalled");

  a_rdec_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(
      m_rdec_valid, m_rdec_ready, m_rdec_id
  ))
  else $error("m_rdec dropped or changed while stalled");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(m_lrd_valid && m_crd_valid))
  else $error("link and copy reads requested together");

  a_lrd_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) p_answer(
      m_lrd_valid && m_lrd_ready, m_lrd_rsp_valid
  ))
  else $error("link read response missing");

  a_crd_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) p_answer(
      m_crd_valid && m_crd_ready, m_crd_rsp_valid
  ))
  else $error("copy read response missing");

  // ==========================================================================
  // Read request slice
  // ==========================================================================
  // A context has at most one read between its load and its grant, the slice
  // holds at most two, and the granted read carries the address and kind that
  // its context presented when it was loaded.
  bit                read_waiting[NUM_CTX];
  bit                read_is_copy[NUM_CTX];
  logic [CELL_W-1:0] read_addr   [NUM_CTX];

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) read_waiting[c] = 0;
    end else begin
      automatic int waiting = 0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (rd_grant[c]) begin
          assert (read_waiting[c])
          else $error("read of context %0d granted but never loaded", c);
          if (read_is_copy[c]) begin
            assert (m_crd_valid && m_crd_copy == read_addr[c][COPY_W-1:0])
            else
              $error(
                  "copy read of context %0d granted with copy %0d, loaded %0d",
                  c,
                  m_crd_copy,
                  read_addr[c][COPY_W-1:0]
              );
          end else begin
            assert (m_lrd_valid && m_lrd_cell == read_addr[c])
            else
              $error(
                  "link read of context %0d granted with cell %0d, loaded %0d",
                  c,
                  m_lrd_cell,
                  read_addr[c]
              );
          end
          read_waiting[c] = 0;
        end
        if (rd_load[c]) begin
          assert (!read_waiting[c])
          else $error("second read of context %0d loaded before the first was granted", c);
          read_waiting[c] = 1;
          read_is_copy[c] = rd_copy[c];
          read_addr[c]    = rd_addr[c*CELL_W+:CELL_W];
        end
        waiting += int'(read_waiting[c]);
      end
      assert (waiting <= 2)
      else $error("%0d reads wait in the two-entry request slice", waiting);
    end
  end
  /* verilator lint_on BLKSEQ */

  // ==========================================================================
  // Cells, frees and releases
  // ==========================================================================
  a_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_deq_valid |-> m_deq_bytes != 0 && m_deq_bytes <= `RP_CELL_BYTES &&
                    (m_deq_last || m_deq_bytes == `RP_CELL_BYTES))
  else $error("m_deq_bytes out of range");

  a_mark_first :
  assert property (@(posedge clk) disable iff (!rst_n) m_deq_valid && m_deq_mark |-> m_deq_first)
  else $error("mark on a cell other than the first");

  a_cfree_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfree_valid |-> m_deq_valid && m_deq_ready && cfree_cell == m_deq_cell)
  else $error("cell freed outside its m_deq handshake");

  a_ird_last :
  assert property (@(posedge clk) disable iff (!rst_n) ird_valid |-> $past(
      m_deq_valid && m_deq_ready && m_deq_last && cfree_valid
  ))
  else $error("ingress release without a unicast last cell");

  a_rdec_room :
  assert property (@(posedge clk) disable iff (!rst_n) copy_done |-> rdec_push_ready)
  else $error("count decrement FIFO overflow");

  // A copy's cells stay allocated, and the copy goes back after its last cell.
  a_copy_no_cfree :
  assert property (@(posedge clk) disable iff (!rst_n) cfree_valid |-> !out_copy)
  else $error("cell of a copy freed on m_deq");

  a_cpfree_last :
  assert property (@(posedge clk) disable iff (!rst_n) cpfree_valid |-> $past(copy_done))
  else $error("copy freed without its last cell");

  a_cpfree_each :
  assert property (@(posedge clk) disable iff (!rst_n) copy_done |=> cpfree_valid)
  else $error("copy not freed after its last cell");

  // ==========================================================================
  // Credits
  // ==========================================================================
  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      wire [CREDIT_W-1:0] count = credit_count[p*CREDIT_W+:CREDIT_W];

      a_credit_range :
      assert property (@(posedge clk) disable iff (!rst_n) count <= CREDIT_MAX)
      else $error("port %0d holds %0d credits", p, count);

      a_credit_pick :
      assert property (@(posedge clk) disable iff (!rst_n) pick[p] |-> count != 0)
      else $error("port %0d picked without a credit", p);

      a_port_credit :
      assert property (@(posedge clk) disable iff (!rst_n) port_credit[p] == (count != 0))
      else $error("port_credit of port %0d does not match its count", p);

      a_overflow_set :
      assert property (@(posedge clk) disable iff (!rst_n)
        credit_return[p] && count == CREDIT_MAX |=> evt_credit_overflow[p])
      else $error("credit overflow on port %0d not reported", p);

      a_overflow_only :
      assert property (@(posedge clk) disable iff (!rst_n) evt_credit_overflow[p] |-> $past(
          credit_return[p] && count == CREDIT_MAX
      ))
      else $error("spurious credit overflow on port %0d", p);
    end
  endgenerate

  // ==========================================================================
  // Reference models
  // ==========================================================================
  // mac_credit follows the credits as the MAC sees them, from cells that left
  // on m_deq. The next cell of a port is taken from the link word of its
  // previous cell when that cell leaves, because the freed cell can be
  // granted, linked and read again before the next one leaves.
  int                  mac_credit    [ NUM_PORTS];
  int                  ctx_count     [ NUM_PORTS];
  bit                  in_packet     [ NUM_PORTS];
  logic [  CELL_W-1:0] expect_next   [ NUM_PORTS];
  bit   [         1:0] packet_info   [ NUM_PORTS] [$];
  int                  succ_pending  [NUM_QUEUES];
  bit                  read_seen     [ NUM_CELLS];
  logic [  CELL_W-1:0] next_of       [ NUM_CELLS];
  logic [         1:0] lrd_pipe_v;
  logic [2*CELL_W-1:0] lrd_pipe_cell;

  // The models update in place within the cycle, so they use blocking
  // assignments on purpose.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        mac_credit[i] = int'(CREDIT_MAX);
        ctx_count[i]  = 0;
        in_packet[i]  = 0;
        packet_info[i].delete();
      end
      for (int i = 0; i < NUM_QUEUES; i++) succ_pending[i] = 0;
      for (int i = 0; i < NUM_CELLS; i++) read_seen[i] = 0;
      lrd_pipe_v = 0;
    end else begin

      // link reads and their answers
      if (lrd_pipe_v[1]) next_of[lrd_pipe_cell[CELL_W+:CELL_W]] = m_lrd_rsp_data[CELL_W-1:0];
      lrd_pipe_v    = {lrd_pipe_v[0], m_lrd_valid && m_lrd_ready};
      lrd_pipe_cell = {lrd_pipe_cell[0+:CELL_W], m_lrd_cell};
      if (m_lrd_valid && m_lrd_ready) read_seen[m_lrd_cell] = 1;

      // port status against the started and finished packets
      for (int i = 0; i < NUM_PORTS; i++) begin
        assert (port_ctx_one[i] == (ctx_count[i] < 2))
        else $error("port_ctx_one of port %0d is wrong", i);
        assert (port_ctx_two[i] == (ctx_count[i] == 0))
        else $error("port_ctx_two of port %0d is wrong", i);
        if (ps_hit[i]) begin
          assert (port_ctx_one[i])
          else $error("packet start on port %0d with no free context", i);
          packet_info[i].push_back({ps_need_succ, ps_qd[QD_COPY_BIT]});
        end
        ctx_count[i] = ctx_count[i] + ps_hit[i] - (pick[i] && cand_last[i]);
        assert (ctx_count[i] >= 0 && ctx_count[i] <= 2)
        else $error("port %0d holds %0d packet contexts", i, ctx_count[i]);
      end

      // head advances
      if (ps_valid && ps_need_succ) succ_pending[ps_queue]++;
      if (ha_valid) begin
        assert (succ_pending[ha_queue] > 0)
        else $error("head advance on queue %0d without a need_succ start", ha_queue);
        succ_pending[ha_queue]--;
      end

      // cells on m_deq
      if (m_deq_valid && m_deq_ready) begin
        automatic int port = int'(m_deq_port);
        automatic bit [1:0] info = (packet_info[port].size() != 0) ? packet_info[port][0] : 2'b00;
        automatic bit needs_read = !m_deq_last || (info[1] && !info[0]);
        assert (packet_info[port].size() != 0)
        else $error("cell on port %0d with no started packet", port);
        assert (mac_credit[port] > 0)
        else $error("cell sent on port %0d without a credit", port);
        mac_credit[port]--;
        if (m_deq_first) begin
          assert (!in_packet[port])
          else $error("packets interleaved on port %0d", port);
        end else begin
          assert (in_packet[port])
          else $error("cell on port %0d outside a packet", port);
          assert (m_deq_cell == expect_next[port])
          else $error("cell %0d on port %0d out of order", m_deq_cell, port);
        end
        if (needs_read) begin
          assert (read_seen[m_deq_cell])
          else $error("cell %0d sent before its link read was granted", m_deq_cell);
        end
        if (cfree_valid) read_seen[m_deq_cell] = 0;
        expect_next[port] = next_of[m_deq_cell];
        in_packet[port]   = !m_deq_last;
        if (m_deq_last && packet_info[port].size() != 0) void'(packet_info[port].pop_front());
      end

      for (int i = 0; i < NUM_PORTS; i++) begin
        if (credit_return[i] && credit_count[i*CREDIT_W+:CREDIT_W] != CREDIT_MAX) mac_credit[i]++;
        assert (mac_credit[i] <= CREDIT_MAX)
        else $error("port %0d returned more credits than cells", i);
      end
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule

bind rp_deq rp_deq_chk #(
    .NUM_PORTS      (NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT),
    .CLASS_GROUPS   (CLASS_GROUPS),
    .NUM_CELLS      (NUM_CELLS),
    .COPY_ENTRIES   (COPY_ENTRIES)
) u_chk (.*);
