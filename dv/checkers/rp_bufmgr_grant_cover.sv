// ============================================================================
// rp_bufmgr_grant_cover.sv : completed-packet FIFO cover point
// ============================================================================

module rp_bufmgr_grant_cover #(
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [$clog2(DEPTH+1)-1:0] pkt_count
);

  cp_pkt_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) pkt_count == DEPTH)
    rp_cover_pkg::hit("cp_pkt_fifo_full");

endmodule

bind rp_bufmgr_grant rp_bufmgr_grant_cover #(
    .DEPTH(PKT_DEPTH)
) u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .pkt_count(pkt_count)
);
