// ============================================================================
// rp_csr_queue.v : one queue's scheduler and threshold settings
// ============================================================================
`include "rp_tm_defs.vh"

module rp_csr_queue #(
    parameter MARK_W        = 15,
    parameter RESET_QUANTUM = 9216,
    parameter RESET_ALPHA   = 5,
    parameter RESET_MARK    = 16384
) (
    input wire clk,
    input wire rst_n,

    // register writes
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`RP_APB_DATA_W-1:0] write_word,     // only the low field bits are kept
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                      write_quantum,
    input wire                      write_alpha,
    input wire                      write_mark,

    // register values
    output wire [`RP_QUANTUM_W-1:0] quantum,
    output wire [  `RP_ALPHA_W-1:0] alpha,
    output wire [       MARK_W-1:0] mark
);

  localparam QUANTUM_W = `RP_QUANTUM_W;
  localparam ALPHA_W = `RP_ALPHA_W;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  reg [QUANTUM_W-1:0] quantum_reg;
  reg [  ALPHA_W-1:0] alpha_reg;
  reg [   MARK_W-1:0] mark_reg;

  always @(posedge clk) begin
    if (!rst_n) quantum_reg <= RESET_QUANTUM[QUANTUM_W-1:0];
    else if (write_quantum) quantum_reg <= write_word[QUANTUM_W-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) alpha_reg <= RESET_ALPHA[ALPHA_W-1:0];
    else if (write_alpha) alpha_reg <= write_word[ALPHA_W-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) mark_reg <= RESET_MARK[MARK_W-1:0];
    else if (write_mark) mark_reg <= write_word[MARK_W-1:0];
  end

  assign quantum = quantum_reg;
  assign alpha   = alpha_reg;
  assign mark    = mark_reg;

endmodule
