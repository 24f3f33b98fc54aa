// ============================================================================
// rp_tm_formal.sv : formal harness of the traffic manager
// ============================================================================
`include "rp_tm_defs.vh"

module rp_tm_formal (
    input wire clk,

    input wire                      s_enq_valid,
    input wire [     `RP_LEN_W-1:0] s_enq_length,
    input wire [               1:0] s_enq_port,
    input wire [    `RP_PRIO_W-1:0] s_enq_prio,
    input wire [               3:0] s_enq_dest,
    input wire [`RP_QUEUE_IN_W-1:0] s_enq_queue,
    input wire                      m_grant_ready,
    input wire                      m_deq_ready,
    input wire [               3:0] credit_return,
    input wire [4*`RP_NUM_PRIO-1:0] pause_rx,
    input wire [               1:0] watch_port_in,
    input wire                      watch_queue_in,
    input wire                      track_first,
    input wire                      track_second
);

  // verilog_format: off
  localparam NUM_PORTS       = 4;
  localparam QUEUES_PER_PORT = 2;
  localparam NUM_CELLS       = 32;
  localparam PORT_W          = 2;
  localparam QID_W           = 1;
  localparam CELL_W          = 5;
  localparam CREDIT_W        = 5;
  localparam SEQ_W           = 8;
  localparam NC_QUEUE        = QUEUES_PER_PORT - 1;
  localparam MAX_BYTES       = `RP_CELL_BYTES;
  localparam SERVICE_BOUND   = 18;
  localparam TRIP_LIMIT      = 22;
  // verilog_format: on

  // ==========================================================================
  // Reset and symbolic choices
  // ==========================================================================
  reg  init_reg = 1'b1;
  wire rst_n = !init_reg;

  always @(posedge clk) init_reg <= 1'b0;

  // The watched queue is taken from the inputs in the reset cycle and then held
  reg [PORT_W-1:0] watch_port;
  reg [ QID_W-1:0] watch_queue;

  always @(posedge clk) begin
    if (init_reg) begin
      watch_port  <= watch_port_in;
      watch_queue <= watch_queue_in;
    end
  end

  // ==========================================================================
  // Block
  // ==========================================================================
  wire                      s_enq_ready;
  wire                      m_grant_valid;
  wire [        CELL_W-1:0] m_grant_cell;
  wire                      m_grant_first;
  wire                      m_grant_last;
  wire                      m_grant_drop;
  wire                      m_deq_valid;
  wire [        CELL_W-1:0] m_deq_cell;
  wire [        PORT_W-1:0] m_deq_port;
  wire [         QID_W-1:0] m_deq_queue;
  wire                      m_deq_first;
  wire                      m_deq_last;
  wire [   `RP_BYTES_W-1:0] m_deq_bytes;
  wire                      m_deq_mark;
  wire [4*`RP_NUM_PRIO-1:0] xoff_tx;
  wire                      stat_sched_eval;
  wire [`RP_APB_DATA_W-1:0] s_apb_prdata;
  wire                      s_apb_pready;
  wire                      s_apb_pslverr;

  // APB is idle in every proof
  wire                      s_apb_psel = 1'b0;
  wire                      s_apb_penable = 1'b0;
  wire                      s_apb_pwrite = 1'b0;
  wire [`RP_APB_ADDR_W-1:0] s_apb_paddr = {`RP_APB_ADDR_W{1'b0}};
  wire [`RP_APB_DATA_W-1:0] s_apb_pwdata = {`RP_APB_DATA_W{1'b0}};
  wire [               3:0] s_apb_pstrb = 4'b0000;
  wire [               2:0] s_apb_pprot = 3'b000;

  rp_tm #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (1),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (8),
      .BUILD          (`RP_BUILD_FORMAL)
  ) u_tm (
      .*
  );

  // ==========================================================================
  // Port events
  // ==========================================================================
  wire enq_hs = s_enq_valid && s_enq_ready;
  wire grant_hs = m_grant_valid && m_grant_ready;
  wire grant_start = grant_hs && m_grant_first;
  wire grant_cell_hs = grant_hs && !m_grant_drop;
  wire deq_hs = m_deq_valid && m_deq_ready;
  wire deq_start = deq_hs && m_deq_first;
  wire deq_watch = deq_start && m_deq_port == watch_port && m_deq_queue == watch_queue;

  wire one_dest = s_enq_dest != 0 && (s_enq_dest & (s_enq_dest - 1'b1)) == 0;
  wire enq_unicast = s_enq_length != 0 && s_enq_length <= `RP_MAX_LEN &&
                     s_enq_queue < QUEUES_PER_PORT && one_dest;
  wire enq_watch = enq_unicast && s_enq_dest[watch_port] && s_enq_queue == QID_W'(watch_queue);

  wire [2:0] watch_prio = 3'(4 * watch_queue);
  wire watch_dropmode = u_tm.q_dropmode[watch_port*QUEUES_PER_PORT+watch_queue];

  // ==========================================================================
  // Environment
  // ==========================================================================
  reg enq_wait_reg;
  reg [`RP_LEN_W-1:0] enq_length_reg;
  reg [PORT_W-1:0] enq_port_reg;
  reg [`RP_PRIO_W-1:0] enq_prio_reg;
  reg [3:0] enq_dest_reg;
  reg [`RP_QUEUE_IN_W-1:0] enq_queue_reg;
  reg [NUM_PORTS*CREDIT_W-1:0] owed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      enq_wait_reg <= 1'b0;
      owed_reg     <= {NUM_PORTS * CREDIT_W{1'b0}};
    end else begin
      enq_wait_reg   <= s_enq_valid && !s_enq_ready;
      enq_length_reg <= s_enq_length;
      enq_port_reg   <= s_enq_port;
      enq_prio_reg   <= s_enq_prio;
      enq_dest_reg   <= s_enq_dest;
      enq_queue_reg  <= s_enq_queue;
      for (int port = 0; port < NUM_PORTS; port++)
      owed_reg[port*CREDIT_W+:CREDIT_W] <= owed_reg[port*CREDIT_W+:CREDIT_W] +
          CREDIT_W'(deq_hs && m_deq_port == port) - CREDIT_W'(credit_return[port]);
    end
  end

  always @* begin
    u_length : assume (!s_enq_valid || s_enq_length <= MAX_BYTES);
    if (rst_n && enq_wait_reg) begin
      u_enq_hold :
      assume (s_enq_valid && s_enq_length == enq_length_reg && s_enq_port == enq_port_reg &&
              s_enq_prio == enq_prio_reg && s_enq_dest == enq_dest_reg &&
              s_enq_queue == enq_queue_reg);
    end

`ifdef RP_FORMAL_SERVICE
    // A live egress side and a quiet watched queue
    u_deq_ready : assume (m_deq_ready);
    u_pause_low : assume (!pause_rx[watch_port*`RP_NUM_PRIO+watch_prio]);
    if (watch_queue != NC_QUEUE) begin
      u_no_control : assume (!s_enq_valid || !s_enq_dest[watch_port] || s_enq_queue != NC_QUEUE);
    end
`endif
  end

  genvar port;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_credit
      wire [CREDIT_W-1:0] owed = owed_reg[port*CREDIT_W+:CREDIT_W];

      always @* begin
        u_credit_owed : assume (!credit_return[port] || owed != 0);
`ifdef RP_FORMAL_SERVICE
        u_credit_prompt : assume (credit_return[port] == (owed != 0));
`endif
      end
    end
  endgenerate

  // ==========================================================================
  // Request order
  // ==========================================================================
  reg [SEQ_W-1:0] enq_count_reg;
  reg [SEQ_W-1:0] start_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      enq_count_reg   <= {SEQ_W{1'b0}};
      start_count_reg <= {SEQ_W{1'b0}};
    end else begin
      if (enq_hs) enq_count_reg <= enq_count_reg + 1'b1;
      if (grant_start) start_count_reg <= start_count_reg + 1'b1;
    end
  end

  // ==========================================================================
  // Packet trackers
  // ==========================================================================
  // verilog_format: off
  localparam [2:0] TRK_IDLE    = 3'd0;
  localparam [2:0] TRK_REQUEST = 3'd1;
  localparam [2:0] TRK_GRANT   = 3'd2;
  localparam [2:0] TRK_QUEUED  = 3'd3;
  localparam [2:0] TRK_LEFT    = 3'd4;
  localparam [2:0] TRK_CLOSED  = 3'd5;
  // verilog_format: on

  reg [2:0] first_state_reg;
  reg [SEQ_W-1:0] first_seq_reg;
  reg [CELL_W-1:0] first_cell_reg;
  reg first_flush_reg;
  reg [2:0] second_state_reg;
  reg [SEQ_W-1:0] second_seq_reg;
  reg [CELL_W-1:0] second_cell_reg;
  reg second_flush_reg;

  wire first_take = first_state_reg == TRK_IDLE && enq_hs && enq_watch && track_first;
  wire second_take = second_state_reg == TRK_IDLE && first_state_reg != TRK_IDLE && !first_take &&
                     enq_hs && enq_watch && track_second;
  wire first_start = first_state_reg == TRK_REQUEST && grant_start &&
                     start_count_reg == first_seq_reg;
  wire second_start = second_state_reg == TRK_REQUEST && grant_start &&
                      start_count_reg == second_seq_reg;
  wire first_out = deq_start && m_deq_cell == first_cell_reg;
  wire second_out = deq_start && m_deq_cell == second_cell_reg;
  wire first_regrant = grant_cell_hs && m_grant_cell == first_cell_reg;
  wire second_regrant = grant_cell_hs && m_grant_cell == second_cell_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_state_reg  <= TRK_IDLE;
      second_state_reg <= TRK_IDLE;
      first_flush_reg  <= 1'b0;
      second_flush_reg <= 1'b0;
    end else begin
      if (watch_dropmode) begin
        first_flush_reg  <= first_state_reg != TRK_IDLE;
        second_flush_reg <= second_state_reg != TRK_IDLE;
      end

      case (first_state_reg)
        TRK_IDLE:
        if (first_take) begin
          first_state_reg <= TRK_REQUEST;
          first_seq_reg   <= enq_count_reg;
          first_flush_reg <= watch_dropmode;
        end
        TRK_REQUEST:
        if (first_start) begin
          first_cell_reg  <= m_grant_cell;
          first_state_reg <= m_grant_drop ? TRK_CLOSED : m_grant_last ? TRK_QUEUED : TRK_GRANT;
        end
        TRK_GRANT: if (grant_hs && m_grant_last) first_state_reg <= TRK_QUEUED;
        TRK_QUEUED: if (first_out && deq_watch) first_state_reg <= TRK_LEFT;
        TRK_LEFT: if (first_regrant && m_grant_first) first_state_reg <= TRK_CLOSED;
        default: ;
      endcase

      case (second_state_reg)
        TRK_IDLE:
        if (second_take) begin
          second_state_reg <= TRK_REQUEST;
          second_seq_reg   <= enq_count_reg;
          second_flush_reg <= watch_dropmode;
        end
        TRK_REQUEST:
        if (second_start) begin
          second_cell_reg  <= m_grant_cell;
          second_state_reg <= m_grant_drop ? TRK_CLOSED : m_grant_last ? TRK_QUEUED : TRK_GRANT;
        end
        TRK_GRANT: if (grant_hs && m_grant_last) second_state_reg <= TRK_QUEUED;
        TRK_QUEUED: if (second_out && deq_watch) second_state_reg <= TRK_LEFT;
        TRK_LEFT: if (second_regrant && m_grant_first) second_state_reg <= TRK_CLOSED;
        default: ;
      endcase
    end
  end

  wire first_held = first_state_reg == TRK_GRANT || first_state_reg == TRK_QUEUED;
  wire second_held = second_state_reg == TRK_GRANT || second_state_reg == TRK_QUEUED;

  // ==========================================================================
  // Longest trip
  // ==========================================================================
  reg [SEQ_W-1:0] trip_reg;
  reg walk_reg;
  reg walk_done_reg;
  wire trip_last = deq_hs && m_deq_last && m_deq_port == watch_port &&
                   (walk_reg || (first_out && first_state_reg == TRK_QUEUED));

  always @(posedge clk) begin
    if (!rst_n) begin
      trip_reg      <= {SEQ_W{1'b0}};
      walk_reg      <= 1'b0;
      walk_done_reg <= 1'b0;
    end else begin
      if (trip_last) walk_done_reg <= 1'b1;
      if (first_take || first_state_reg != TRK_IDLE) trip_reg <= trip_reg + 1'b1;
      if (first_out && first_state_reg == TRK_QUEUED) walk_reg <= 1'b1;
      else if (deq_hs && m_deq_last && m_deq_port == watch_port) walk_reg <= 1'b0;
    end
  end

`ifdef RP_FORMAL_TRIP
  // One packet through an idle block
  always @* begin
    u_trip_alone :
    assume (!s_enq_valid || (first_state_reg == TRK_IDLE && track_first && enq_watch));
    u_trip_grant : assume (m_grant_ready);
    u_trip_deq : assume (m_deq_ready);
    u_trip_pause : assume (pause_rx == 0);
  end
`endif

  wire trip_open = !walk_done_reg && (first_state_reg == TRK_REQUEST ||
                   first_state_reg == TRK_GRANT || first_state_reg == TRK_QUEUED ||
                   first_state_reg == TRK_LEFT);


  // ==========================================================================
  // Service wait
  // ==========================================================================
  reg [7:0] wait_reg;

  always @(posedge clk) begin
    if (!rst_n || deq_watch || first_state_reg != TRK_QUEUED) wait_reg <= 8'd0;
    else if (wait_reg != 8'hff) wait_reg <= wait_reg + 1'b1;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
`ifdef RP_FORMAL_PACKET
      // Leaves only once, whole, on its own queue, and holds its cells until then
      a_packet_joined : assert (!(first_out && first_state_reg == TRK_GRANT));
      a_packet_queue : assert (!(first_out && first_state_reg == TRK_QUEUED) || deq_watch);
      a_packet_once : assert (!(first_out && first_state_reg == TRK_LEFT));
      a_packet_kept : assert (!(first_regrant && first_held && !first_flush_reg));
`endif
`ifdef RP_FORMAL_ORDER
      a_queue_order :
      assert (!(second_out && second_held && deq_watch && first_held && !first_flush_reg &&
                !second_flush_reg));
`endif
`ifdef RP_FORMAL_TRIP
      a_trip_length : assert (!trip_open || trip_reg <= TRIP_LIMIT);
`endif
`ifdef RP_FORMAL_SERVICE
      a_service_bound : assert (wait_reg <= SERVICE_BOUND);
`endif
    end
  end

`ifdef RP_FORMAL_DROPMODE
  genvar queue;

  generate
    for (queue = 0; queue < NUM_PORTS * QUEUES_PER_PORT; queue = queue + 1) begin : g_dropmode
      localparam PORT = queue / QUEUES_PER_PORT;
      localparam INDEX = queue % QUEUES_PER_PORT;

      wire [  `RP_PRIO_W-1:0] prio = u_tm.cfg_prio_map[INDEX*`RP_PRIO_W+:`RP_PRIO_W];
      wire [`RP_NUM_PRIO-1:0] xoff = xoff_tx[PORT*`RP_NUM_PRIO+:`RP_NUM_PRIO];

      always @(posedge clk) begin
        if (rst_n) a_dropmode_xoff : assert (!u_tm.q_dropmode[queue] || !xoff[prio]);
      end
    end
  endgenerate
`endif

endmodule
