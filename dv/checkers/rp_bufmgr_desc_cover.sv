// ============================================================================
// rp_bufmgr_desc_cover.sv : descriptor write buffer cover points
// ============================================================================

module rp_bufmgr_desc_cover #(
    parameter int DEPTH      = 7,
    parameter int DEAD_DEPTH = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            dsc_put,
    input logic [               DEPTH-1:0] dsc_slot,
    input logic [               DEPTH-1:0] dsc_match,
    input logic                            wb_put,
    input logic [               DEPTH-1:0] put_slot,
    input logic [               DEPTH-1:0] wb_valid,
    input logic                            s1_valid,
    input logic                            s2_valid,
    input logic [$clog2(DEAD_DEPTH+1)-1:0] dead_count
);

  // ==========================================================================
  // Entries held by decrements
  // ==========================================================================
  // A decrement enters only while three entries beyond those in flight are
  // free, so decrements hold at most DEPTH - 2 entries, in the buffer and in
  // the pipeline, when a descriptor write comes.
  logic [DEPTH-1:0] from_decrement;
  int               held;

  always_ff @(posedge clk) begin
    for (int s = 0; s < DEPTH; s++) begin
      if (!rst_n) from_decrement[s] <= 1'b0;
      else if (dsc_put && dsc_slot[s]) from_decrement[s] <= 1'b0;
      else if (wb_put && put_slot[s]) from_decrement[s] <= 1'b1;
    end
  end

  always_comb begin
    held = int'(s1_valid) + int'(s2_valid);
    for (int s = 0; s < DEPTH; s++) held += int'(wb_valid[s] && from_decrement[s]);
  end

  cp_descriptor_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      dsc_put && dsc_match == '0 && held == DEPTH - 2 && (wb_valid & ~from_decrement) == '0)
    rp_cover_pkg::hit("cp_descriptor_buffer_full");

  // ==========================================================================
  // Dead-packet FIFO
  // ==========================================================================
  cp_dead_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) dead_count == DEAD_DEPTH)
    rp_cover_pkg::hit("cp_dead_fifo_full");

endmodule

bind rp_bufmgr_desc rp_bufmgr_desc_cover #(
    .DEPTH     (WB_DEPTH),
    .DEAD_DEPTH(DEAD_DEPTH)
) u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .dsc_put   (dsc_put),
    .dsc_slot  (dsc_slot),
    .dsc_match (dsc_match),
    .wb_put    (wb_put),
    .put_slot  (put_slot),
    .wb_valid  (wb_valid_reg),
    .s1_valid  (s1_valid_reg),
    .s2_valid  (s2_valid_reg),
    .dead_count(dead_count)
);
