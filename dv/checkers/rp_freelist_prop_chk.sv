// ============================================================================
// rp_freelist_prop_chk.sv : cell ownership at the free list
// ============================================================================

module rp_freelist_prop_chk #(
    parameter NUM_CELLS = 16384,
    parameter CELL_W    = 14,
    parameter CNT_W     = 15
) (
    input wire              clk,
    input wire              rst_n,
    input wire              alloc_valid,
    input wire [CELL_W-1:0] alloc_cell,
    input wire              alloc_take,
    input wire              rel0_valid,
    input wire [CELL_W-1:0] rel0_cell,
    input wire              rel1_valid,
    input wire [CELL_W-1:0] rel1_cell,
    input wire [ CNT_W-1:0] free_count
);

  // ==========================================================================
  // Cells held outside the free list
  // ==========================================================================
  reg [NUM_CELLS-1:0] held;
  reg [CNT_W-1:0] held_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      held       <= '0;
      held_count <= '0;
    end else begin
      if (rel0_valid) held[rel0_cell] <= 1'b0;
      if (rel1_valid) held[rel1_cell] <= 1'b0;
      if (alloc_take) held[alloc_cell] <= 1'b1;
      held_count <= held_count + CNT_W'(alloc_take) - CNT_W'(rel0_valid) - CNT_W'(rel1_valid);
    end
  end

  // ==========================================================================
  // Ownership and count
  // ==========================================================================
  a_cell_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> alloc_valid)
  else $error("free list taken while empty");

  // An empty free list hands a cell released in the same cycle straight to
  // the allocation, so that cell is still marked held when it is taken.
  wire handed_over = (rel0_valid && rel0_cell == alloc_cell) ||
                     (rel1_valid && rel1_cell == alloc_cell);

  a_cell_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_take |-> !held[alloc_cell] || handed_over)
  else $error("cell %0d granted while held", $sampled(alloc_cell));

  a_cell_release0_held :
  assert property (@(posedge clk) disable iff (!rst_n) rel0_valid |-> held[rel0_cell])
  else $error("cell %0d released on port 0 while free", rel0_cell);

  a_cell_release1_held :
  assert property (@(posedge clk) disable iff (!rst_n) rel1_valid |-> held[rel1_cell])
  else $error("cell %0d released on port 1 while free", rel1_cell);

  a_cell_release_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel0_valid && rel1_valid |-> rel0_cell != rel1_cell)
  else $error("cell %0d released twice in one cycle", rel0_cell);

  a_cell_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_count + held_count == NUM_CELLS)
  else
    $error("free count %0d and %0d held cells do not make %0d", free_count, held_count, NUM_CELLS);

endmodule

bind rp_bufmgr_freelist rp_freelist_prop_chk #(
    .NUM_CELLS(NUM_CELLS),
    .CELL_W   (CELL_W),
    .CNT_W    (CNT_W)
) u_freelist_prop_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc_valid(alloc_valid),
    .alloc_cell (alloc_cell),
    .alloc_take (alloc_take),
    .rel0_valid (rel0_valid),
    .rel0_cell  (rel0_cell),
    .rel1_valid (rel1_valid),
    .rel1_cell  (rel1_cell),
    .free_count (free_count)
);
