// ============================================================================
// rp_tm_prop_chk.sv : packet, order and service properties
// ============================================================================

`include "rp_tm_defs.vh"

module rp_tm_prop_chk #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384
) (
    input wire                                               clk,
    input wire                                               rst_n,
    input wire                                               s_enq_valid,
    input wire                                               s_enq_ready,
    input wire [                              `RP_LEN_W-1:0] s_enq_length,
    input wire [                      $clog2(NUM_PORTS)-1:0] s_enq_port,
    input wire [                 (1<<$clog2(NUM_PORTS))-1:0] s_enq_dest,
    input wire [                         `RP_QUEUE_IN_W-1:0] s_enq_queue,
    input wire                                               m_grant_valid,
    input wire                                               m_grant_ready,
    input wire [                      $clog2(NUM_CELLS)-1:0] m_grant_cell,
    input wire                                               m_grant_first,
    input wire                                               m_grant_last,
    input wire                                               m_grant_drop,
    input wire                                               m_deq_valid,
    input wire                                               m_deq_ready,
    input wire [                      $clog2(NUM_CELLS)-1:0] m_deq_cell,
    input wire [                      $clog2(NUM_PORTS)-1:0] m_deq_port,
    input wire [                $clog2(QUEUES_PER_PORT)-1:0] m_deq_queue,
    input wire                                               m_deq_first,
    input wire                                               m_deq_last,
    input wire [                              NUM_PORTS-1:0] credit_return,
    input wire [                 NUM_PORTS*`RP_NUM_PRIO-1:0] pause_rx,
    input wire [              NUM_PORTS*QUEUES_PER_PORT-1:0] q_dropmode,
    input wire [             QUEUES_PER_PORT*`RP_PRIO_W-1:0] cfg_prio_map,
    input wire [        `RP_CAL_SLOTS*$clog2(NUM_PORTS)-1:0] cfg_cal_port,
    input wire [                                `RP_CAL_W:0] cfg_cal_len,
    input wire                                               cfg_cal_load,
    input wire [NUM_PORTS*QUEUES_PER_PORT*`RP_QUANTUM_W-1:0] cfg_q_quantum,
    input wire [   NUM_PORTS*CLASS_GROUPS*`RP_QUANTUM_W-1:0] cfg_g_quantum,
    input wire [                              NUM_PORTS-1:0] cfg_apply
);

  // verilog_format: off
  localparam NUM_QUEUES    = NUM_PORTS * QUEUES_PER_PORT;
  localparam NC_QUEUE      = QUEUES_PER_PORT - 1;
  localparam PORT_W        = $clog2(NUM_PORTS);
  localparam QNT_W         = `RP_QUANTUM_W;
  localparam REQ_DEPTH     = 64;
  localparam IDLE_PATH     = 9;
  localparam COPY_READ     = 3;
  // Claims of at most four other ports, 16 each, can go ahead of the slot
  localparam CLAIM_HOLDERS = (NUM_PORTS - 1 < 4) ? NUM_PORTS - 1 : 4;
  localparam CLAIM_AHEAD   = CLAIM_HOLDERS * `RP_CAL_SLOTS / 4;
  // verilog_format: on

  // ==========================================================================
  // Requests until their first grant
  // ==========================================================================
  typedef struct packed {
    logic [31:0]          seq;
    logic                 single;
    logic [NUM_PORTS-1:0] ports;
    logic [31:0]          queue;
  } request_t;

  request_t        request_fifo                                                     [REQ_DEPTH];
  reg       [ 6:0] request_count;
  reg       [ 5:0] request_head;
  reg       [31:0] enq_seq;
  request_t        enq_request;
  request_t        grant_request;
  request_t        packet_request;

  wire             enq_hs = s_enq_valid && s_enq_ready;
  wire             grant_hs = m_grant_valid && m_grant_ready;
  wire             grant_start = grant_hs && m_grant_first;
  wire             grant_cell = grant_hs && !m_grant_drop;
  wire             deq_hs = m_deq_valid && m_deq_ready;
  wire             deq_start = deq_hs && m_deq_first;
  wire      [31:0] deq_queue = 32'(m_deq_port) * QUEUES_PER_PORT + 32'(m_deq_queue);

  always @* begin
    enq_request        = '0;
    enq_request.seq    = enq_seq;
    enq_request.single = s_enq_length <= `RP_CELL_BYTES;
    enq_request.queue  = NUM_QUEUES;
    if (s_enq_length != 0 && s_enq_length <= `RP_MAX_LEN && 32'(s_enq_port) < NUM_PORTS &&
        32'(s_enq_queue) < QUEUES_PER_PORT) begin
      enq_request.ports = s_enq_dest[NUM_PORTS-1:0];
      if ($onehot(enq_request.ports))
        for (int port = 0; port < NUM_PORTS; port++)
        if (enq_request.ports[port]) enq_request.queue = port * QUEUES_PER_PORT + 32'(s_enq_queue);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      request_count <= '0;
      request_head  <= '0;
      enq_seq       <= '0;
    end else begin
      if (enq_hs) begin
        request_fifo[6'(request_head+request_count)] <= enq_request;
        enq_seq <= enq_seq + 1;
      end
      if (grant_start) request_head <= request_head + 1'b1;
      request_count <= request_count + (enq_hs ? 1 : 0) - (grant_start ? 1 : 0);
    end
  end

  always @* begin
    grant_request = packet_request;
    if (grant_start) grant_request = request_fifo[request_head];
  end

  always @(posedge clk) if (grant_hs) packet_request <= grant_request;

  // ==========================================================================
  // Drop-mode epochs
  // ==========================================================================
  // A packet whose queue enters drop mode after its first grant may be
  // flushed, so its cells can come back without an m_deq.
  reg [7:0] storm_epoch[NUM_QUEUES];
  reg [NUM_QUEUES-1:0] dropmode_before;

  always @(posedge clk) begin
    if (!rst_n) begin
      dropmode_before <= '0;
      for (int queue = 0; queue < NUM_QUEUES; queue++) storm_epoch[queue] <= '0;
    end else begin
      dropmode_before <= q_dropmode;
      for (int queue = 0; queue < NUM_QUEUES; queue++)
      if (q_dropmode[queue] && !dropmode_before[queue])
        storm_epoch[queue] <= storm_epoch[queue] + 1'b1;
    end
  end

  // ==========================================================================
  // Packets by first cell
  // ==========================================================================
  reg [NUM_PORTS-1:0] pending_ports[NUM_CELLS];
  reg [31:0] pending_seq[NUM_CELLS];
  reg [31:0] pending_queue[NUM_CELLS];
  reg [7:0] pending_epoch[NUM_CELLS];
  reg pending_dropmode[NUM_CELLS];
  reg [NUM_CELLS-1:0] joined;
  reg [31:0] last_seq_out[NUM_QUEUES];
  reg [NUM_QUEUES-1:0] any_out;
  reg [$clog2(NUM_CELLS)-1:0] packet_cell;

  wire [$clog2(NUM_CELLS)-1:0] grant_id = grant_start ? m_grant_cell : packet_cell;
  wire deq_known = pending_ports[m_deq_cell][m_deq_port];
  wire [31:0] deq_seq = pending_seq[m_deq_cell];
  wire deq_unicast = pending_queue[m_deq_cell] < NUM_QUEUES;

  function automatic logic flushable(input logic [$clog2(NUM_CELLS)-1:0] id);
    logic [31:0] queue = pending_queue[id];
    if (queue >= NUM_QUEUES) return 1'b1;
    return pending_dropmode[id] || q_dropmode[queue] || storm_epoch[queue] != pending_epoch[id];
  endfunction

  // The first cell of a unicast packet still waiting to leave
  wire regrant_waiting = grant_cell && pending_ports[m_grant_cell] != '0 && !flushable(
      m_grant_cell
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < NUM_CELLS; id++) pending_ports[id] <= '0;
      joined  <= '0;
      any_out <= '0;
    end else begin
      if (grant_start) packet_cell <= m_grant_cell;
      if (grant_start && !m_grant_drop) begin
        pending_ports[m_grant_cell] <= grant_request.ports;
        pending_seq[m_grant_cell] <= grant_request.seq;
        pending_queue[m_grant_cell] <= grant_request.queue;
        pending_epoch[m_grant_cell] <=
            (grant_request.queue < NUM_QUEUES) ? storm_epoch[grant_request.queue] : '0;
        pending_dropmode[m_grant_cell] <=
            (grant_request.queue < NUM_QUEUES) ? q_dropmode[grant_request.queue] : 1'b1;
        joined[m_grant_cell] <= 1'b0;
      end else if (grant_cell && !m_grant_first) begin
        pending_ports[m_grant_cell] <= '0;
      end
      if (grant_cell && m_grant_last) joined[grant_id] <= 1'b1;
      if (deq_start && deq_known) begin
        pending_ports[m_deq_cell][m_deq_port] <= 1'b0;
        last_seq_out[deq_queue] <= deq_seq;
        any_out[deq_queue] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Packets and order
  // ==========================================================================
  a_packet_once :
  assert property (@(posedge clk) disable iff (!rst_n) deq_start |-> deq_known)
  else
    $error(
        "cell %0d leaves port %0d as the first cell of no waiting packet", m_deq_cell, m_deq_port
    );

  a_packet_joined :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_start && deq_known |-> joined[m_deq_cell])
  else $error("packet %0d leaves before its last grant", m_deq_cell);

  a_packet_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_start && deq_known && deq_unicast |-> pending_queue[m_deq_cell] == deq_queue)
  else $error("packet %0d leaves on queue %0d, not on its own", m_deq_cell, deq_queue);

  a_packet_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !regrant_waiting)
  else $error("cell %0d granted again before its packet left", m_grant_cell);

  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_start && deq_known && any_out[deq_queue] |-> deq_seq > last_seq_out[deq_queue])
  else
    $error(
        "queue %0d sends request %0d after request %0d", deq_queue, deq_seq, last_seq_out[deq_queue]
    );

  // ==========================================================================
  // Calendar and quanta in force
  // ==========================================================================
  // The calendar is taken at its load strobe, and the search uses it from the
  // second cycle after. Waits are held at zero from the strobe until then,
  // because a wait that spans two calendars has neither bound.
  typedef struct packed {
    logic [NUM_PORTS-1:0] slotted;
    logic [7:0]           gap;
  } calendar_t;

  calendar_t calendar;
  reg [1:0] calendar_settle;
  reg [NUM_PORTS-1:0] quanta_small;
  wire [15:0] load_bound = 16'(IDLE_PATH + COPY_READ + (NUM_PORTS - 1)) + 16'(calendar.gap) - 16'd1;
  wire [15:0] service_bound = load_bound + 16'(CLAIM_AHEAD);

  // Largest distance between two slots of one port, over the slotted ports
  function automatic calendar_t calendar_shape(input logic [`RP_CAL_SLOTS*PORT_W-1:0] ports,
                                               input logic [`RP_CAL_W:0] length);
    int first_slot[NUM_PORTS];
    int last_slot [NUM_PORTS];
    calendar_shape = '0;
    for (int slot = 0; slot < `RP_CAL_SLOTS; slot++) begin
      int port = int'(ports[slot*PORT_W+:PORT_W]);
      if (slot < int'(length) && port < NUM_PORTS) begin
        if (!calendar_shape.slotted[port]) first_slot[port] = slot;
        else if (slot - last_slot[port] > int'(calendar_shape.gap))
          calendar_shape.gap = 8'(slot - last_slot[port]);
        calendar_shape.slotted[port] = 1'b1;
        last_slot[port] = slot;
      end
    end
    for (int port = 0; port < NUM_PORTS; port++)
    if (calendar_shape.slotted[port] &&
        first_slot[port] + int'(length) - last_slot[port] > int'(calendar_shape.gap))
      calendar_shape.gap = 8'(first_slot[port] + int'(length) - last_slot[port]);
  endfunction

  // A port with a quantum below one frame can need several replenishments
  // for one pick, which the bound has no term for. Its DRR queues are left
  // out from the APPLY that could bring such a quantum into force until the
  // next reset, whose quanta are all 9,216 bytes.
  function automatic logic port_quanta_small(input int port);
    port_quanta_small = 1'b0;
    for (int index = 0; index < NC_QUEUE; index++)
    if (int'(cfg_q_quantum[(port*QUEUES_PER_PORT+index)*QNT_W+:QNT_W]) < `RP_MAX_LEN)
      port_quanta_small = 1'b1;
    for (int group = 0; group < CLASS_GROUPS; group++)
    if (int'(cfg_g_quantum[(port*CLASS_GROUPS+group)*QNT_W+:QNT_W]) < `RP_MAX_LEN)
      port_quanta_small = 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      calendar_settle <= 2'd3;
      quanta_small    <= '0;
    end else begin
      if (cfg_cal_load) begin
        calendar        <= calendar_shape(cfg_cal_port, cfg_cal_len);
        calendar_settle <= 2'd2;
      end else if (calendar_settle != 0) begin
        calendar_settle <= calendar_settle - 1'b1;
      end
      for (int port = 0; port < NUM_PORTS; port++)
      if (cfg_apply[port] && port_quanta_small(port)) quanta_small[port] <= 1'b1;
    end
  end

  // ==========================================================================
  // Service wait
  // ==========================================================================
  // The wait is counted only while the block holds single-cell unicast
  // packets alone. A multicast or multi-cell packet that never leaves on
  // m_deq (a flushed one, or a pruned copy) ends the counting until reset.
  reg [15:0] long_count;
  reg [NUM_PORTS-1:0] long_walk;
  reg [15:0] waiting[NUM_QUEUES];
  reg [15:0] service_wait[NUM_QUEUES];
  reg [4:0] credits[NUM_PORTS];

  // A multicast packet counts once for every requested port, and each copy
  // takes one off as its last cell leaves.
  wire long_start = grant_start && !m_grant_drop &&
                    (!grant_request.single || grant_request.queue >= NUM_QUEUES);
  wire [15:0] long_copies = (grant_request.queue >= NUM_QUEUES) ? 16'($countones(
      grant_request.ports
  )) : 16'd1;
  wire long_end = deq_hs && m_deq_last &&
                  (deq_start ? deq_known && !deq_unicast : long_walk[m_deq_port]);
  wire join_counted = grant_cell && m_grant_last && grant_request.queue < NUM_QUEUES &&
                      !(grant_start ? q_dropmode[grant_request.queue] : flushable(
      packet_cell
  ));
  wire leave_counted = deq_start && deq_known && deq_unicast && !flushable(m_deq_cell);

  always @(posedge clk) begin
    if (!rst_n) begin
      long_count <= '0;
      long_walk  <= '0;
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        waiting[queue]      <= '0;
        service_wait[queue] <= '0;
      end
      for (int port = 0; port < NUM_PORTS; port++) credits[port] <= 5'(`RP_CREDITS_PER_PORT);
    end else begin
      long_count <= long_count + (long_start ? long_copies : 16'd0) - 16'(long_end);
      if (deq_start) long_walk[m_deq_port] <= deq_known && !m_deq_last;
      else if (deq_hs && m_deq_last) long_walk[m_deq_port] <= 1'b0;

      for (int port = 0; port < NUM_PORTS; port++)
      credits[port] <= credits[port] - 5'(deq_hs && 32'(m_deq_port) == port) +
          5'(credit_return[port] && credits[port] < `RP_CREDITS_PER_PORT);

      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (q_dropmode[queue]) waiting[queue] <= '0;
        else
          waiting[queue] <= waiting[queue] +
              16'(join_counted && grant_request.queue == queue) -
              16'(leave_counted && deq_queue == queue && waiting[queue] != 0);
        if (service_open(queue)) service_wait[queue] <= service_wait[queue] + 1'b1;
        else service_wait[queue] <= '0;
      end
    end
  end

  // A queue of the port other than the network-control queue waits only
  // while it is the port's one backlogged queue, because the bound has no
  // term for other DRR queues' turns. A port that no slot names is never
  // evaluated, so its queues have no bound.
  function automatic logic service_ready(input int queue);
    int   port = queue / QUEUES_PER_PORT;
    int   index = queue % QUEUES_PER_PORT;
    int   prio = 32'(cfg_prio_map[index*`RP_PRIO_W+:`RP_PRIO_W]);
    logic alone = 1'b1;
    for (int other = 0; other < QUEUES_PER_PORT; other++)
    if (other != index && waiting[port*QUEUES_PER_PORT+other] != 0) alone = 1'b0;
    return waiting[queue] != 0 && long_count == 0 && m_deq_ready && credits[port] != 0 &&
        !pause_rx[port*`RP_NUM_PRIO+prio] && !(deq_start && deq_queue == queue) &&
        calendar.slotted[port] && (index == NC_QUEUE || (alone && !quanta_small[port]));
  endfunction

  function automatic logic service_open(input int queue);
    return service_ready(queue) && calendar_settle == 0 && !cfg_cal_load;
  endfunction

  // A wait that was ready through the settle cycles of a load starts with
  // no claim ahead of it, since every claim lapses at the load, so it keeps
  // the bound without the claims term until it ends.
  reg [NUM_QUEUES-1:0] from_load;

  always @(posedge clk) begin
    if (!rst_n || cfg_cal_load) from_load <= '1;
    else
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        logic kept;
        kept = (calendar_settle != 0) ? service_ready(queue) : service_open(queue);
        from_load[queue] <= from_load[queue] && kept;
      end
  end

  reg service_late;
  reg [15:0] service_max;

  always @(posedge clk) begin
    if (!rst_n) service_max <= '0;
    else
      for (int queue = 0; queue < NUM_QUEUES; queue++)
      if (service_wait[queue] > service_max) service_max <= service_wait[queue];
  end

  final $display("service wait max %0d", service_max);

  always @* begin
    service_late = 1'b0;
    for (int queue = 0; queue < NUM_QUEUES; queue++)
    if (service_wait[queue] > (from_load[queue] ? load_bound : service_bound)) service_late = 1'b1;
  end

  a_service_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !service_late)
  else
    $error(
        "a backlogged queue waited more than %0d cycles (%0d from a load)",
        $sampled(
            service_bound
        ),
        $sampled(
            load_bound
        )
    );

endmodule

bind rp_tm rp_tm_prop_chk #(
    .NUM_PORTS      (NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT),
    .CLASS_GROUPS   (CLASS_GROUPS),
    .NUM_CELLS      (NUM_CELLS)
) u_tm_prop_chk (.*);
