// ============================================================================
// rp_csr_counter.v : saturating event counter
// ============================================================================
`include "rp_tm_defs.vh"

module rp_csr_counter #(
    parameter WIDTH = 32,
    parameter INC_W = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [INC_W-1:0] inc,
    input  wire             clear,
    output wire [WIDTH-1:0] count
);

  reg  [WIDTH-1:0] count_reg;
  wire [  WIDTH:0] count_sum;
  wire [WIDTH-1:0] count_next;
  wire             count_en;

  assign count_sum = {1'b0, count_reg} + {{(WIDTH + 1 - INC_W) {1'b0}}, inc};
  assign count_next = clear ? {WIDTH{1'b0}} :
      (count_sum[WIDTH] ? {WIDTH{1'b1}} : count_sum[WIDTH-1:0]);
  assign count_en = clear | (|inc);

  always @(posedge clk) begin
    if (!rst_n) count_reg <= {WIDTH{1'b0}};
    else if (count_en) count_reg <= count_next;
  end

  assign count = count_reg;

endmodule
