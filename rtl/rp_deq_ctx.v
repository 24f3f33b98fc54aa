// ============================================================================
// rp_deq_ctx.v : one packet context and its cell walk
// ============================================================================
`include "rp_tm_defs.vh"

module rp_deq_ctx #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    clk,
    rst_n,
    start,
    start_qd,
    start_queue,
    start_need_succ,
    rd_request,
    rd_copy,
    rd_addr,
    rd_succ,
    rd_load,
    rd_grant,
    rsp_walk,
    rsp_copy,
    rsp_cell,
    pop,
    busy,
    busy_next,
    cell_ready,
    head_cell,
    first,
    last,
    bytes,
    mark,
    copy,
    global_queue,
    ingress_port,
    pg,
    ncells,
    packet_id,
    copy_index
);

  // The shared width header defines more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // packet start
  input wire start;
  input wire [QD_W-1:0] start_qd;
  input wire [GQ_W-1:0] start_queue;
  input wire start_need_succ;

  // link and copy reads
  output wire rd_request;
  output wire rd_copy;
  output wire [CELL_W-1:0] rd_addr;
  output wire rd_succ;
  input wire rd_load;
  input wire rd_grant;
  input wire rsp_walk;
  input wire rsp_copy;
  input wire [CELL_W-1:0] rsp_cell;

  // cell send
  input wire pop;
  output wire busy;
  output wire busy_next;
  output wire cell_ready;
  output wire [CELL_W-1:0] head_cell;
  output wire first;
  output wire last;
  output wire [`RP_BYTES_W-1:0] bytes;
  output wire mark;
  output wire copy;
  output wire [GQ_W-1:0] global_queue;
  output wire [PORT_W-1:0] ingress_port;
  output wire [`RP_PG_W-1:0] pg;
  output wire [`RP_NCELL_W-1:0] ncells;
  output wire [CELL_W-1:0] packet_id;
  output wire [COPY_W-1:0] copy_index;

  localparam NCELL_W = `RP_NCELL_W;
  localparam BYTES_W = `RP_BYTES_W;
  localparam SHIFT = `RP_CELL_SHIFT;
  localparam [BYTES_W-1:0] FULL_BYTES = `RP_CELL_BYTES;
  localparam [NCELL_W-1:0] ONE_CELL = 1;

  // ==========================================================================
  // Packet start fields
  // ==========================================================================
  wire start_copy = start_qd[QD_COPY_BIT];
  wire [ID_W-1:0] start_id = start_qd[QD_ID_LSB+:ID_W];
  wire [`RP_LEN_W-1:0] start_len = start_qd[QD_LEN_LSB+:`RP_LEN_W];
  wire start_partial = |start_len[SHIFT-1:0];
  wire [  NCELL_W-1:0] start_ncells = start_len[`RP_LEN_W-1:SHIFT] +
      {{(NCELL_W - 1) {1'b0}}, start_partial};
  wire [BYTES_W-1:0] start_tail = start_partial ? {1'b0, start_len[SHIFT-1:0]} : FULL_BYTES;

  // A single-cell unicast packet with no successor to fetch needs no read, so
  // its cell enters the ready queue at the start.
  wire start_direct = ~start_copy & (start_ncells == ONE_CELL) & ~start_need_succ;

  // ==========================================================================
  // Descriptor
  // ==========================================================================
  reg busy_reg;
  reg copy_reg;
  reg succ_reg;
  reg mark_reg;
  reg [PORT_W-1:0] port_reg;
  reg [`RP_PG_W-1:0] pg_reg;
  reg [GQ_W-1:0] queue_reg;
  reg [NCELL_W-1:0] ncells_reg;
  reg [BYTES_W-1:0] tail_reg;
  reg [COPY_W-1:0] copy_index_reg;

  wire done = pop & last;
  wire busy_en = start | done;

  always @(posedge clk)
    if (!rst_n) busy_reg <= 1'b0;
    else if (busy_en) busy_reg <= start;

  always @(posedge clk)
    if (start) begin
      copy_reg       <= start_copy;
      succ_reg       <= start_need_succ;
      mark_reg       <= start_qd[QD_MARK_BIT];
      port_reg       <= start_qd[QD_PORT_LSB+:PORT_W];
      pg_reg         <= start_qd[QD_PG_LSB+:`RP_PG_W];
      queue_reg      <= start_queue;
      ncells_reg     <= start_ncells;
      tail_reg       <= start_tail;
      copy_index_reg <= start_id[COPY_W-1:0];
    end

  // ==========================================================================
  // Walk state
  // ==========================================================================
  reg  [ CELL_W-1:0] walk_cell_reg;
  reg                walk_ok_reg;
  reg  [NCELL_W-1:0] walk_left_reg;
  reg                copy_read_reg;
  reg                rd_pend_reg;
  reg  [ CELL_W-1:0] packet_reg;
  reg  [        1:0] rq_count_reg;

  wire               rq_room = ~rq_count_reg[1];
  wire               needs_read = (|walk_left_reg[NCELL_W-1:1]) | (succ_reg & ~copy_reg);
  wire               link_grant = rd_grant & ~copy_read_reg;
  wire               direct_push = busy_reg & walk_ok_reg & ~needs_read & rq_room;
  wire               walk_push = link_grant | direct_push;

  wire               walk_cell_en = start | rsp_walk;
  wire [ CELL_W-1:0] walk_cell_next = start ? start_id[CELL_W-1:0] : rsp_cell;

  always @(posedge clk) if (walk_cell_en) walk_cell_reg <= walk_cell_next;

  wire walk_ok_en = start | rsp_walk | walk_push;
  wire walk_ok_next = start ? ~start_copy & ~start_direct : rsp_walk;

  always @(posedge clk)
    if (!rst_n) walk_ok_reg <= 1'b0;
    else if (walk_ok_en) walk_ok_reg <= walk_ok_next;

  wire walk_left_en = start | walk_push;
  wire [NCELL_W-1:0] walk_left_next = start ?
      (start_direct ? {NCELL_W{1'b0}} : start_ncells) : walk_left_reg - 1'b1;

  always @(posedge clk)
    if (!rst_n) walk_left_reg <= {NCELL_W{1'b0}};
    else if (walk_left_en) walk_left_reg <= walk_left_next;

  wire copy_read_en = start | (rd_grant & copy_read_reg);

  always @(posedge clk)
    if (!rst_n) copy_read_reg <= 1'b0;
    else if (copy_read_en) copy_read_reg <= start & start_copy;

  wire rd_pend_en = rd_load | rd_grant;

  always @(posedge clk)
    if (!rst_n) rd_pend_reg <= 1'b0;
    else if (rd_pend_en) rd_pend_reg <= rd_load;

  wire packet_en = rsp_walk & rsp_copy;

  always @(posedge clk) if (packet_en) packet_reg <= rsp_cell;

  // ==========================================================================
  // Ready queue
  // ==========================================================================
  // Cells whose link read has been granted, or that need none, wait here in
  // order. Two entries let the walk run one cell ahead of the sends.
  reg  [CELL_W-1:0] rq0_reg;
  reg  [CELL_W-1:0] rq1_reg;

  wire              rq_push = walk_push | (start & start_direct);
  wire [CELL_W-1:0] rq_push_cell = start ? start_id[CELL_W-1:0] : walk_cell_reg;
  wire              rq_empty = (rq_count_reg == 2'd0);
  wire              rq_one = (rq_count_reg == 2'd1);
  wire              rq_two = rq_count_reg[1];

  wire              rq_shift = pop & rq_two;
  wire              rq0_en = rq_shift | (rq_push & (rq_empty | (rq_one & pop)));
  wire [CELL_W-1:0] rq0_next = rq_shift ? rq1_reg : rq_push_cell;
  wire              rq1_en = rq_push & ((rq_one & ~pop) | rq_shift);

  always @(posedge clk) if (rq0_en) rq0_reg <= rq0_next;

  always @(posedge clk) if (rq1_en) rq1_reg <= rq_push_cell;

  wire       rq_count_en = rq_push ^ pop;
  wire [1:0] rq_count_next = rq_push ? rq_count_reg + 1'b1 : rq_count_reg - 1'b1;

  always @(posedge clk)
    if (!rst_n) rq_count_reg <= 2'd0;
    else if (rq_count_en) rq_count_reg <= rq_count_next;

  // ==========================================================================
  // Send position
  // ==========================================================================
  reg  [NCELL_W-1:0] send_left_reg;

  wire               send_left_en = start | pop;
  wire [NCELL_W-1:0] send_left_next = start ? start_ncells : send_left_reg - 1'b1;

  always @(posedge clk)
    if (!rst_n) send_left_reg <= {NCELL_W{1'b0}};
    else if (send_left_en) send_left_reg <= send_left_next;

  // ==========================================================================
  // Read request
  // ==========================================================================
  // The request is raised in the cycle a response arrives, one cycle before
  // the walk cell register shows it, so a context can read once every four
  // cycles. The arbiter samples the address a cycle later.
  wire walk_request = needs_read & rq_room & (walk_ok_reg | rsp_walk);

  assign rd_request = (start & ~start_direct) |
      (busy_reg & ~rd_pend_reg & (copy_read_reg | walk_request));
  assign rd_copy = copy_read_reg;
  assign rd_addr = walk_cell_reg;
  assign rd_succ = copy_read_reg ? succ_reg : ~(|walk_left_reg[NCELL_W-1:1]);

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign busy = busy_reg;
  assign busy_next = start | (busy_reg & ~done);
  assign cell_ready = ~rq_empty;
  assign head_cell = rq0_reg;
  assign first = (send_left_reg == ncells_reg);
  assign last = (send_left_reg == ONE_CELL);
  assign bytes = last ? tail_reg : FULL_BYTES;
  assign mark = mark_reg & first;
  assign copy = copy_reg;
  assign global_queue = queue_reg;
  assign ingress_port = port_reg;
  assign pg = pg_reg;
  assign ncells = ncells_reg;
  assign packet_id = packet_reg;
  assign copy_index = copy_index_reg;

endmodule
