// ============================================================================
// rp_csr_count_cover.sv : counter drain cover points
// ============================================================================

module rp_csr_count_cover #(
    parameter int FIRST_PEND_W  = 9,
    parameter int SECOND_PEND_W = 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [              1:0] add_kinds,
    input logic [              1:0] add_from_wrote,
    input logic [             31:0] add_base_first,
    input logic [             31:0] add_base_second,
    input logic [ FIRST_PEND_W-1:0] add_first,
    input logic [SECOND_PEND_W-1:0] add_second
);

  // ==========================================================================
  // Drain forwarding and saturation
  // ==========================================================================
  logic [1:0] overflow;

  assign overflow[0] = (33'(add_base_first) + 33'(add_first)) > 33'h0_FFFF_FFFF;
  assign overflow[1] = (33'(add_base_second) + 33'(add_second)) > 33'h0_FFFF_FFFF;

  cp_counter_drain_forward :
  cover property (@(posedge clk) disable iff (!rst_n) (add_kinds & add_from_wrote) != '0)
    rp_cover_pkg::hit("cp_counter_drain_forward");

  cp_counter_drain_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) (add_kinds & overflow) != '0)
    rp_cover_pkg::hit("cp_counter_drain_saturated");

endmodule

bind rp_csr_count rp_csr_count_cover #(
    .FIRST_PEND_W (FIRST_PEND_W),
    .SECOND_PEND_W(SECOND_PEND_W)
) u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .add_kinds      (add_kinds),
    .add_from_wrote (add_from_wrote_reg),
    .add_base_first (add_base_first),
    .add_base_second(add_base_second),
    .add_first      (add_first_reg),
    .add_second     (add_second_reg)
);
