// ============================================================================
// rp_deq_port.v : two packet contexts of one egress port
// ============================================================================
`include "rp_tm_defs.vh"

module rp_deq_port #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096,
    parameter PORT            = 0
) (
    clk,
    rst_n,
    ps_hit,
    ps_qd,
    ps_queue,
    ps_need_succ,
    rd_request,
    rd_copy,
    rd_addr,
    rd_succ,
    rd_queue,
    rd_load,
    rd_grant,
    rsp_walk,
    rsp_copy,
    rsp_cell,
    pick,
    cand_ready,
    cand_cell,
    cand_queue,
    cand_first,
    cand_last,
    cand_bytes,
    cand_mark,
    cand_copy,
    cand_ingress_port,
    cand_pg,
    cand_ncells,
    cand_packet_id,
    cand_copy_index,
    ctx_one,
    ctx_two
);

  // The shared width header defines more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // packet start
  input wire ps_hit;
  input wire [QD_W-1:0] ps_qd;
  input wire [GQ_W-1:0] ps_queue;
  input wire ps_need_succ;

  // reads, one bit per context
  output wire [1:0] rd_request;
  output wire [1:0] rd_copy;
  output wire [2*CELL_W-1:0] rd_addr;
  output wire [1:0] rd_succ;
  output wire [2*GQ_W-1:0] rd_queue;
  input wire [1:0] rd_load;
  input wire [1:0] rd_grant;
  input wire [1:0] rsp_walk;
  input wire rsp_copy;
  input wire [CELL_W-1:0] rsp_cell;

  // send candidate of the context in progress
  input wire pick;
  output wire cand_ready;
  output wire [CELL_W-1:0] cand_cell;
  output wire [QID_W-1:0] cand_queue;
  output wire cand_first;
  output wire cand_last;
  output wire [`RP_BYTES_W-1:0] cand_bytes;
  output wire cand_mark;
  output wire cand_copy;
  output wire [PORT_W-1:0] cand_ingress_port;
  output wire [`RP_PG_W-1:0] cand_pg;
  output wire [`RP_NCELL_W-1:0] cand_ncells;
  output wire [CELL_W-1:0] cand_packet_id;
  output wire [COPY_W-1:0] cand_copy_index;

  // context status
  output wire ctx_one;
  output wire ctx_two;

  localparam integer QUEUE_BASE_INT = PORT * QUEUES_PER_PORT;
  localparam [GQ_W-1:0] QUEUE_BASE = QUEUE_BASE_INT[GQ_W-1:0];

  // ==========================================================================
  // Context order
  // ==========================================================================
  // current_reg names the context in progress. A packet start takes it when
  // it is free, otherwise the other one, so the older packet is always the
  // current one.
  reg                      current_reg;

  wire [              1:0] busy;
  wire [              1:0] busy_next;
  wire [              1:0] cell_ready;
  wire [     2*CELL_W-1:0] head_cell;
  wire [              1:0] first;
  wire [              1:0] last;
  wire [2*`RP_BYTES_W-1:0] bytes;
  wire [              1:0] mark;
  wire [              1:0] copy;
  wire [       2*GQ_W-1:0] queue;
  wire [     2*PORT_W-1:0] ingress_port;
  wire [   2*`RP_PG_W-1:0] pg;
  wire [2*`RP_NCELL_W-1:0] ncells;
  wire [     2*CELL_W-1:0] packet_id;
  wire [     2*COPY_W-1:0] copy_index;

  wire                     start_slot = busy[current_reg] ? ~current_reg : current_reg;
  wire [              1:0] start = {ps_hit & start_slot, ps_hit & ~start_slot};
  wire [              1:0] pop = {pick & current_reg, pick & ~current_reg};
  wire                     done = pick & last[current_reg];

  always @(posedge clk)
    if (!rst_n) current_reg <= 1'b0;
    else if (done) current_reg <= ~current_reg;

  // ==========================================================================
  // Contexts
  // ==========================================================================
  genvar s;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_ctx
      rp_deq_ctx #(
          .NUM_PORTS      (NUM_PORTS),
          .QUEUES_PER_PORT(QUEUES_PER_PORT),
          .CLASS_GROUPS   (CLASS_GROUPS),
          .NUM_CELLS      (NUM_CELLS),
          .COPY_ENTRIES   (COPY_ENTRIES)
      ) u_ctx (
          .clk            (clk),
          .rst_n          (rst_n),
          .start          (start[s]),
          .start_qd       (ps_qd),
          .start_queue    (ps_queue),
          .start_need_succ(ps_need_succ),
          .rd_request     (rd_request[s]),
          .rd_copy        (rd_copy[s]),
          .rd_addr        (rd_addr[s*CELL_W+:CELL_W]),
          .rd_succ        (rd_succ[s]),
          .rd_load        (rd_load[s]),
          .rd_grant       (rd_grant[s]),
          .rsp_walk       (rsp_walk[s]),
          .rsp_copy       (rsp_copy),
          .rsp_cell       (rsp_cell),
          .pop            (pop[s]),
          .busy           (busy[s]),
          .busy_next      (busy_next[s]),
          .cell_ready     (cell_ready[s]),
          .head_cell      (head_cell[s*CELL_W+:CELL_W]),
          .first          (first[s]),
          .last           (last[s]),
          .bytes          (bytes[s*`RP_BYTES_W+:`RP_BYTES_W]),
          .mark           (mark[s]),
          .copy           (copy[s]),
          .global_queue   (queue[s*GQ_W+:GQ_W]),
          .ingress_port   (ingress_port[s*PORT_W+:PORT_W]),
          .pg             (pg[s*`RP_PG_W+:`RP_PG_W]),
          .ncells         (ncells[s*`RP_NCELL_W+:`RP_NCELL_W]),
          .packet_id      (packet_id[s*CELL_W+:CELL_W]),
          .copy_index     (copy_index[s*COPY_W+:COPY_W])
      );
    end
  endgenerate

  assign rd_queue = queue;

  // ==========================================================================
  // Send candidate
  // ==========================================================================
  wire [QID_W-1:0] cand_low = queue[current_reg*GQ_W+:QID_W];

  assign cand_ready        = cell_ready[current_reg];
  assign cand_cell         = head_cell[current_reg*CELL_W+:CELL_W];
  assign cand_queue        = cand_low - QUEUE_BASE[QID_W-1:0];
  assign cand_first        = first[current_reg];
  assign cand_last         = last[current_reg];
  assign cand_bytes        = bytes[current_reg*`RP_BYTES_W+:`RP_BYTES_W];
  assign cand_mark         = mark[current_reg];
  assign cand_copy         = copy[current_reg];
  assign cand_ingress_port = ingress_port[current_reg*PORT_W+:PORT_W];
  assign cand_pg           = pg[current_reg*`RP_PG_W+:`RP_PG_W];
  assign cand_ncells       = ncells[current_reg*`RP_NCELL_W+:`RP_NCELL_W];
  assign cand_packet_id    = packet_id[current_reg*CELL_W+:CELL_W];
  assign cand_copy_index   = copy_index[current_reg*COPY_W+:COPY_W];

  // ==========================================================================
  // Context status
  // ==========================================================================
  reg  ctx_one_reg;
  reg  ctx_two_reg;

  wire status_en = ps_hit | done;

  always @(posedge clk)
    if (!rst_n) begin
      ctx_one_reg <= 1'b1;
      ctx_two_reg <= 1'b1;
    end else if (status_en) begin
      ctx_one_reg <= ~(busy_next[0] & busy_next[1]);
      ctx_two_reg <= ~(busy_next[0] | busy_next[1]);
    end

  assign ctx_one = ctx_one_reg;
  assign ctx_two = ctx_two_reg;

endmodule
