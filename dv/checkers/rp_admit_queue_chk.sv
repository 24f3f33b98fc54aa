// ============================================================================
// rp_admit_queue_chk.sv : admission queue and copy counter assertions
// ============================================================================
`include "rp_tm_defs.vh"

module rp_admit_queue_chk #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    input logic                                                       clk,
    input logic                                                       rst_n,
    input logic                                                       erp_valid,
    input logic [              $clog2(NUM_PORTS*QUEUES_PER_PORT)-1:0] erp_queue,
    input logic [                                    `RP_NCELL_W-1:0] erp_cells,
    input logic                                                       erf_valid,
    input logic [              $clog2(NUM_PORTS*QUEUES_PER_PORT)-1:0] erf_queue,
    input logic [                                $clog2(NUM_CELLS):0] erf_cells,
    input logic [                      NUM_PORTS*QUEUES_PER_PORT-1:0] pre_qsel,
    input logic [NUM_PORTS*QUEUES_PER_PORT*($clog2(NUM_CELLS)+1)-1:0] qused_reg
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SUM_W = CNT_W + 10;

  // ==========================================================================
  // Queue select
  // ==========================================================================
  // Every destination port holds the same one-hot select. The copies are data
  // registers without reset, so they are compared once they have agreed.
  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_qsel
    wire  same = pre_qsel[p*QUEUES_PER_PORT+:QUEUES_PER_PORT] === pre_qsel[0+:QUEUES_PER_PORT];
    logic agreed;

    always_ff @(posedge clk)
      if (!rst_n) agreed <= 1'b0;
      else if (same) agreed <= 1'b1;

    a_qsel_copy :
    assert property (@(posedge clk) disable iff (!rst_n) agreed |-> same)
    else $error("rp_admit: queue select copy %0d differs", p);
  end

  // ==========================================================================
  // Counter range
  // ==========================================================================
  logic first_cycle;

  always_ff @(posedge clk) first_cycle <= !rst_n;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    wire [SUM_W-1:0] used = SUM_W'(qused_reg[q*CNT_W+:CNT_W]);
    wire [SUM_W-1:0] rel = ((erp_valid && erp_queue == GQ_W'(q)) ? SUM_W'(erp_cells) : '0) +
                           ((erf_valid && erf_queue == GQ_W'(q)) ? SUM_W'(erf_cells) : '0);

    logic [SUM_W-1:0] floor_used;

    always_ff @(posedge clk) floor_used <= (rel <= used) ? used - rel : '0;

    a_q_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) rel <= used)
    else $error("rp_admit: queue %0d releases %0d of %0d cells", q, rel, used);

    a_q_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) !first_cycle |-> used >= floor_used)
    else $error("rp_admit: queue %0d count wrapped to %0d", q, used);
  end

endmodule

bind rp_admit_queue rp_admit_queue_chk #(
    .NUM_PORTS      (NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT),
    .CLASS_GROUPS   (CLASS_GROUPS),
    .NUM_CELLS      (NUM_CELLS),
    .COPY_ENTRIES   (COPY_ENTRIES)
) u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .erp_valid(erp_valid_reg),
    .erp_queue(erp_queue_reg),
    .erp_cells(erp_cells_reg),
    .erf_valid(erf_valid_reg),
    .erf_queue(erf_queue_reg),
    .erf_cells(erf_cells_reg),
    .pre_qsel (pre_qsel),
    .qused_reg(qused_reg)
);
