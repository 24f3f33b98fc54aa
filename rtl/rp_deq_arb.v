// ============================================================================
// rp_deq_arb.v : round-robin arbiter over registered requests
// ============================================================================

module rp_deq_arb #(
    parameter N     = 4,
    parameter IDX_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [    N-1:0] req,
    input  wire             advance,
    output wire             grant_valid,
    output wire [    N-1:0] grant,
    output reg  [IDX_W-1:0] grant_index
);

  // ==========================================================================
  // Rotating priority
  // ==========================================================================
  // mask_reg marks the positions after the last winner. The lowest set bit of
  // a vector is isolated with x & -x, which synthesis maps to a fast adder.
  reg  [N-1:0] mask_reg;

  wire [N-1:0] req_upper = req & mask_reg;
  wire [N-1:0] first_upper = req_upper & (~req_upper + 1'b1);
  wire [N-1:0] first_any = req & (~req + 1'b1);

  assign grant       = (|req_upper) ? first_upper : first_any;
  assign grant_valid = |req;

  integer i;
  always @(*) begin
    grant_index = {IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) if (grant[i]) grant_index = grant_index | i[IDX_W-1:0];
  end

  // ==========================================================================
  // Pointer update
  // ==========================================================================
  wire         mask_en = advance & grant_valid;
  wire [N-1:0] mask_next = ~(grant | (grant - 1'b1));

  always @(posedge clk)
    if (!rst_n) mask_reg <= {N{1'b0}};
    else if (mask_en) mask_reg <= mask_next;

endmodule
