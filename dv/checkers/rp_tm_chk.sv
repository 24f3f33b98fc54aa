// ============================================================================
// rp_tm_chk.sv : top-level port assertions of the traffic manager
// ============================================================================

`include "rp_tm_defs.vh"

module rp_tm_chk #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096,
    parameter BUILD           = `RP_BUILD_A
) (
    input wire                               clk,
    input wire                               rst_n,
    input wire                               s_enq_valid,
    input wire                               s_enq_ready,
    input wire [              `RP_LEN_W-1:0] s_enq_length,
    input wire [      $clog2(NUM_PORTS)-1:0] s_enq_port,
    input wire [             `RP_PRIO_W-1:0] s_enq_prio,
    input wire [ (1<<$clog2(NUM_PORTS))-1:0] s_enq_dest,
    input wire [         `RP_QUEUE_IN_W-1:0] s_enq_queue,
    input wire                               m_grant_valid,
    input wire                               m_grant_ready,
    input wire [      $clog2(NUM_CELLS)-1:0] m_grant_cell,
    input wire                               m_grant_first,
    input wire                               m_grant_last,
    input wire                               m_grant_drop,
    input wire                               m_deq_valid,
    input wire                               m_deq_ready,
    input wire [      $clog2(NUM_CELLS)-1:0] m_deq_cell,
    input wire [      $clog2(NUM_PORTS)-1:0] m_deq_port,
    input wire [$clog2(QUEUES_PER_PORT)-1:0] m_deq_queue,
    input wire                               m_deq_first,
    input wire                               m_deq_last,
    input wire [            `RP_BYTES_W-1:0] m_deq_bytes,
    input wire                               m_deq_mark,
    input wire [              NUM_PORTS-1:0] credit_return,
    input wire [ NUM_PORTS*`RP_NUM_PRIO-1:0] pause_rx,
    input wire [ NUM_PORTS*`RP_NUM_PRIO-1:0] xoff_tx,
    input wire                               stat_sched_eval,
    input wire                               s_apb_psel,
    input wire                               s_apb_penable,
    input wire                               s_apb_pwrite,
    input wire [         `RP_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [         `RP_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [                        3:0] s_apb_pstrb,
    input wire [                        2:0] s_apb_pprot,
    input wire [         `RP_APB_DATA_W-1:0] s_apb_prdata,
    input wire                               s_apb_pready,
    input wire                               s_apb_pslverr,

    // internal drop mode and priority map
    input wire [ NUM_PORTS*QUEUES_PER_PORT-1:0] q_dropmode,
    input wire [QUEUES_PER_PORT*`RP_PRIO_W-1:0] cfg_prio_map
);

  localparam NUM_QUEUES = NUM_PORTS * QUEUES_PER_PORT;
  localparam MULTICAST = NUM_QUEUES;
  localparam REQ_DEPTH = 64;

  import rp_chk_pkg::*;

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  a_enq_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(
      s_enq_valid, s_enq_ready, {s_enq_length, s_enq_port, s_enq_prio, s_enq_dest, s_enq_queue}
  ))
  else $error("s_enq request changed before it was accepted");

  a_grant_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(
      m_grant_valid, m_grant_ready, {m_grant_cell, m_grant_first, m_grant_last, m_grant_drop}
  ))
  else $error("m_grant beat changed before it was taken");

  a_deq_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(
      m_deq_valid,
      m_deq_ready,
      {
        m_deq_cell, m_deq_port, m_deq_queue, m_deq_first, m_deq_last, m_deq_bytes, m_deq_mark
      }
  ))
  else $error("m_deq cell changed before it was taken");

  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_n) p_hold(
      s_apb_psel && s_apb_penable,
      s_apb_pready,
      {
        s_apb_pwrite, s_apb_paddr, s_apb_pwdata, s_apb_pstrb, s_apb_pprot
      }
  ))
  else $error("APB access changed before it completed");

  a_grant_drop_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_grant_valid && m_grant_drop |-> m_grant_first && m_grant_last)
  else $error("drop beat without first and last");

  a_deq_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_deq_valid |-> (m_deq_bytes >= 1) && (m_deq_bytes <= `RP_CELL_BYTES) &&
      (m_deq_last || m_deq_bytes == `RP_CELL_BYTES))
  else $error("m_deq byte count out of range");

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Outputs are unknown before the first reset edge in a four-state run
  reg reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_reset_idle :
  assert property (@(posedge clk)
      !rst_n && reset_seen |-> !s_enq_ready && !m_grant_valid && !m_deq_valid && (xoff_tx == '0) &&
      !stat_sched_eval && !s_apb_pready)
  else $error("an output is active while rst_n is low");

  // ==========================================================================
  // Drop mode and XOFF
  // ==========================================================================
  reg [NUM_PORTS*`RP_NUM_PRIO-1:0] dropmode_groups;

  always @* begin
    dropmode_groups = '0;
    for (int q = 0; q < NUM_QUEUES; q++)
    if (q_dropmode[q])
      dropmode_groups[(q/QUEUES_PER_PORT)*`RP_NUM_PRIO+
                      32'(cfg_prio_map[(q%QUEUES_PER_PORT)*`RP_PRIO_W+:`RP_PRIO_W])] = 1'b1;
  end

  a_dropmode_no_xoff :
  assert property (@(posedge clk) disable iff (!rst_n) (xoff_tx & dropmode_groups) == '0)
  else
    $error(
        "xoff_tx %h asserted for a port and priority with a queue in drop mode",
        xoff_tx & dropmode_groups
    );

  // ==========================================================================
  // Queue of each request until its first grant beat
  // ==========================================================================
  reg  [         31:0] request_queue                                                 [REQ_DEPTH];
  reg  [          6:0] request_count;
  reg  [          5:0] request_head;

  wire                 enq_hs = s_enq_valid && s_enq_ready;
  wire                 grant_start = m_grant_valid && m_grant_ready && m_grant_first;
  wire [NUM_PORTS-1:0] enq_ports = s_enq_dest[NUM_PORTS-1:0];
  reg  [         31:0] enq_queue;

  always @* begin
    enq_queue = MULTICAST;
    if ($onehot(enq_ports) && s_enq_queue < QUEUES_PER_PORT)
      for (int p = 0; p < NUM_PORTS; p++)
      if (enq_ports[p]) enq_queue = p * QUEUES_PER_PORT + 32'(s_enq_queue);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      request_count <= '0;
      request_head  <= '0;
    end else begin
      if (enq_hs) request_queue[6'(request_head+request_count)] <= enq_queue;
      if (grant_start) request_head <= request_head + 1'b1;
      request_count <= request_count + (enq_hs ? 1 : 0) - (grant_start ? 1 : 0);
    end
  end

  a_request_depth :
  assert property (@(posedge clk) disable iff (!rst_n) request_count <= REQ_DEPTH)
  else $error("more than %0d requests wait for their first grant", REQ_DEPTH);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) grant_start |-> request_count != 0)
  else $error("first grant beat without a request");

  // ==========================================================================
  // Cells held at the ports
  // ==========================================================================
  // A cell is held from its grant to its first m_deq, which releases a unicast
  // cell. Multicast cells stay longer but are not visible at the ports. A
  // flush frees cells without m_deq, so a held cell may be granted again if
  // its queue entered drop mode after its grant, or was in drop mode then.
  reg [NUM_CELLS-1:0] held;
  reg [31:0] grant_queue;
  reg [31:0] cell_queue[NUM_CELLS];
  reg [7:0] cell_epoch[NUM_CELLS];
  reg cell_flushable[NUM_CELLS];
  reg [7:0] storm_epoch[NUM_QUEUES+1];
  reg [NUM_QUEUES-1:0] dropmode_before;

  wire grant_hs = m_grant_valid && m_grant_ready && !m_grant_drop;
  wire deq_hs = m_deq_valid && m_deq_ready;
  wire deq_held = deq_hs && held[m_deq_cell];
  wire grant_held = grant_hs && held[m_grant_cell];
  wire                 flushed = grant_held && (cell_flushable[m_grant_cell] ||
                       storm_epoch[cell_queue[m_grant_cell]] != cell_epoch[m_grant_cell]);
  wire any_dropmode = |q_dropmode;

  // The queue of the packet being granted
  reg [31:0] packet_queue;

  always @* begin
    grant_queue = packet_queue;
    if (grant_start) grant_queue = request_queue[request_head];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      // verilator lint_off WIDTHCONCAT
      held            <= '0;
      // verilator lint_on WIDTHCONCAT
      packet_queue    <= MULTICAST;
      dropmode_before <= '0;
      for (int q = 0; q <= NUM_QUEUES; q++) storm_epoch[q] <= '0;
    end else begin
      if (grant_hs)
        assert (!held[m_grant_cell] || flushed)
        else $error("pointer %0d granted while still held", m_grant_cell);
      if (deq_held) held[m_deq_cell] <= 1'b0;
      if (grant_hs) begin
        held[m_grant_cell] <= 1'b1;
        cell_queue[m_grant_cell] <= grant_queue;
        cell_epoch[m_grant_cell] <= storm_epoch[grant_queue];
        cell_flushable[m_grant_cell] <= (grant_queue == MULTICAST) ? any_dropmode :
                                        q_dropmode[grant_queue];
      end
      if (m_grant_valid && m_grant_ready) packet_queue <= grant_queue;

      // Storms, also counted for the multicast entry
      dropmode_before <= q_dropmode;
      for (int q = 0; q < NUM_QUEUES; q++)
      if (q_dropmode[q] && !dropmode_before[q]) storm_epoch[q] <= storm_epoch[q] + 1'b1;
      if ((q_dropmode & ~dropmode_before) != '0)
        storm_epoch[MULTICAST] <= storm_epoch[MULTICAST] + 1'b1;
    end
  end

endmodule

bind rp_tm rp_tm_chk #(
    .NUM_PORTS      (NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT),
    .CLASS_GROUPS   (CLASS_GROUPS),
    .NUM_CELLS      (NUM_CELLS),
    .COPY_ENTRIES   (COPY_ENTRIES),
    .BUILD          (BUILD)
) u_tm_chk (.*);
