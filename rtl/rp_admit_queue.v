// ============================================================================
// rp_admit_queue.v : egress queue cell counters
// ============================================================================
`include "rp_tm_defs.vh"

module rp_admit_queue #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    input wire clk,
    input wire rst_n,

    // releases
    input wire                                         erp_valid,
    input wire [$clog2(NUM_PORTS*QUEUES_PER_PORT)-1:0] erp_queue,
    input wire [                      `RP_NCELL_W-1:0] erp_cells,
    input wire                                         erf_valid,
    input wire [$clog2(NUM_PORTS*QUEUES_PER_PORT)-1:0] erf_queue,
    input wire [                  $clog2(NUM_CELLS):0] erf_cells,

    // commit stage charge
    input wire                                 commit_fire,
    input wire [                NUM_PORTS-1:0] charge_adm,
    input wire [NUM_PORTS*QUEUES_PER_PORT-1:0] charge_qsel,
    input wire [              `RP_NCELL_W-1:0] charge_cells,

    // decision read, one queue select per destination port
    input  wire [      NUM_PORTS*QUEUES_PER_PORT-1:0] pre_qsel,
    output wire [NUM_PORTS*($clog2(NUM_CELLS)+1)-1:0] dest_qused
);

  // verilator lint_off UNUSEDPARAM
  // The shared width header defines more than this module uses.
  `include "rp_tm_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam NCELL_W = `RP_NCELL_W;
  localparam REL_W = NCELL_W + 1;
  localparam ARITH_W = ((CNT_W > REL_W) ? CNT_W : REL_W) + 1;

  genvar gp, gq;

  reg [NUM_QUEUES*CNT_W-1:0] qused_reg;

  // ==========================================================================
  // Release capture
  // ==========================================================================
  reg                        erp_valid_reg;
  reg [            GQ_W-1:0] erp_queue_reg;
  reg [         NCELL_W-1:0] erp_cells_reg;
  reg                        erf_valid_reg;
  reg [            GQ_W-1:0] erf_queue_reg;
  reg [           CNT_W-1:0] erf_cells_reg;

  always @(posedge clk)
    if (!rst_n) begin
      erp_valid_reg <= 1'b0;
      erf_valid_reg <= 1'b0;
    end else if (erp_valid | erf_valid | erp_valid_reg | erf_valid_reg) begin
      erp_valid_reg <= erp_valid;
      erf_valid_reg <= erf_valid;
    end

  always @(posedge clk)
    if (erp_valid) begin
      erp_queue_reg <= erp_queue;
      erp_cells_reg <= erp_cells;
    end

  always @(posedge clk)
    if (erf_valid) begin
      erf_queue_reg <= erf_queue;
      erf_cells_reg <= erf_cells;
    end

  // ==========================================================================
  // Queue counters
  // ==========================================================================
  wire [ARITH_W-1:0] erp_rel = {{(ARITH_W - NCELL_W) {1'b0}}, erp_cells_reg};
  wire [ARITH_W-1:0] erf_rel = {{(ARITH_W - CNT_W) {1'b0}}, erf_cells_reg};
  wire [ARITH_W-1:0] q_charge = {{(ARITH_W - NCELL_W) {1'b0}}, charge_cells};

  // verilator lint_off UNUSEDSIGNAL
  // Counts stay below 2^CNT_W, so the top bits of the sums are zero.
  generate
    for (gp = 0; gp < NUM_PORTS; gp = gp + 1) begin : g_qport
      for (gq = 0; gq < QUEUES_PER_PORT; gq = gq + 1) begin : g_queue
        localparam integer GLOBAL_Q = gp * QUEUES_PER_PORT + gq;
        wire hit_pick = erp_valid_reg & (erp_queue_reg == GLOBAL_Q[GQ_W-1:0]);
        wire hit_flush = erf_valid_reg & (erf_queue_reg == GLOBAL_Q[GQ_W-1:0]);
        wire charged = commit_fire & charge_adm[gp] & charge_qsel[GLOBAL_Q];
        wire [ARITH_W-1:0] pick_rel = hit_pick ? erp_rel : {ARITH_W{1'b0}};
        wire [ARITH_W-1:0] flush_rel = hit_flush ? erf_rel : {ARITH_W{1'b0}};
        wire [ARITH_W-1:0] rel = pick_rel + flush_rel;
        wire [ARITH_W-1:0] count = {{(ARITH_W - CNT_W) {1'b0}}, qused_reg[GLOBAL_Q*CNT_W+:CNT_W]};
        wire [ARITH_W-1:0] q_kept = count - rel;
        wire [ARITH_W-1:0] q_more = count + q_charge - rel;
        wire [ARITH_W-1:0] q_next = ({ARITH_W{charged}} & q_more) | ({ARITH_W{~charged}} & q_kept);

        always @(posedge clk)
          if (!rst_n) qused_reg[GLOBAL_Q*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
          else if (charged | hit_pick | hit_flush)
            qused_reg[GLOBAL_Q*CNT_W+:CNT_W] <= q_next[CNT_W-1:0];
      end
    end
  endgenerate
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Decision read
  // ==========================================================================
  // Each destination port reads its own queue through its own copy of the
  // one-hot queue select.
  generate
    for (gp = 0; gp < NUM_PORTS; gp = gp + 1) begin : g_read
      reg [CNT_W-1:0] qused;
      integer q;

      always @(*) begin
        qused = {CNT_W{1'b0}};
        for (q = 0; q < QUEUES_PER_PORT; q = q + 1) begin
          qused = qused | (qused_reg[(gp*QUEUES_PER_PORT+q)*CNT_W+:CNT_W] &
                           {CNT_W{pre_qsel[gp*QUEUES_PER_PORT+q]}});
        end
      end

      assign dest_qused[gp*CNT_W+:CNT_W] = qused;
    end
  endgenerate

endmodule
