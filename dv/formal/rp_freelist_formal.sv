// ============================================================================
// rp_freelist_formal.sv : cell ownership proof at the free list
// ============================================================================

module rp_freelist_formal #(
    parameter NUM_CELLS = 32,
    parameter CELL_W    = 5,
    parameter CNT_W     = 6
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
  reg [NUM_CELLS-1:0] held_reg;
  reg [NUM_CELLS-1:0] held_next;
  reg [    CNT_W-1:0] held_count;

  always @* begin
    held_next = held_reg;
    if (rel0_valid) held_next[rel0_cell] = 1'b0;
    if (rel1_valid) held_next[rel1_cell] = 1'b0;
    if (alloc_take) held_next[alloc_cell] = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) held_reg <= {NUM_CELLS{1'b0}};
    else held_reg <= held_next;
  end

  always @* begin
    held_count = {CNT_W{1'b0}};
    for (int index = 0; index < NUM_CELLS; index++)
    held_count = held_count + CNT_W'(held_reg[index]);
  end

  // ==========================================================================
  // Ownership and count
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      a_cell_take_valid : assert (!alloc_take || alloc_valid);
      a_cell_grant_free :
      assert (!alloc_take || !held_reg[alloc_cell] || (rel0_valid && rel0_cell == alloc_cell) ||
              (rel1_valid && rel1_cell == alloc_cell));
      a_cell_release0_held : assert (!rel0_valid || held_reg[rel0_cell]);
      a_cell_release1_held : assert (!rel1_valid || held_reg[rel1_cell]);
      a_cell_release_pair : assert (!(rel0_valid && rel1_valid) || rel0_cell != rel1_cell);
      a_cell_count : assert (free_count + held_count == NUM_CELLS);
    end
  end

endmodule

bind rp_bufmgr_freelist rp_freelist_formal #(
    .NUM_CELLS(NUM_CELLS),
    .CELL_W   (CELL_W),
    .CNT_W    (CNT_W)
) u_freelist_formal (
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
