// ============================================================================
// rp_fifo_chk.sv : every push taken by the FIFO
// ============================================================================

module rp_fifo_chk #(
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_valid,
    input logic                       s_ready,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  // The FIFO drops a push while it is full, and every user reserves its
  // room ahead, so a refused push is a lost entry.
  a_push_taken :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> s_ready)
  else $error("%m: push refused with %0d of %0d entries held", $sampled(count), DEPTH);

endmodule

bind rp_fifo rp_fifo_chk #(
    .DEPTH(DEPTH)
) u_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .count  (count)
);
