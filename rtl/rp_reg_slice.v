// ============================================================================
// rp_reg_slice.v : full-throughput register slice with skid entry
// ============================================================================

module rp_reg_slice #(
    parameter WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg              main_valid_reg;
  reg  [WIDTH-1:0] main_data_reg;
  reg              skid_valid_reg;
  reg  [WIDTH-1:0] skid_data_reg;
  reg              ready_reg;

  wire             push = s_valid & ready_reg;
  wire             main_free = m_ready | ~main_valid_reg;

  // ==========================================================================
  // Output entry
  // ==========================================================================
  wire             main_en = main_free;
  wire             main_valid_next = skid_valid_reg | push;
  wire             main_load = main_free & main_valid_next;
  wire [WIDTH-1:0] main_data_next = skid_valid_reg ? skid_data_reg : s_data;

  always @(posedge clk)
    if (!rst_n) main_valid_reg <= 1'b0;
    else if (main_en) main_valid_reg <= main_valid_next;

  always @(posedge clk) if (main_load) main_data_reg <= main_data_next;

  // ==========================================================================
  // Skid entry
  // ==========================================================================
  // The skid entry fills only when the output entry is stalled, and it
  // drains into the output entry before new input is taken.
  wire skid_en = main_free ? skid_valid_reg : push;
  wire skid_valid_next = ~main_free;

  always @(posedge clk)
    if (!rst_n) begin
      skid_valid_reg <= 1'b0;
      ready_reg      <= 1'b1;
    end else if (skid_en) begin
      skid_valid_reg <= skid_valid_next;
      ready_reg      <= ~skid_valid_next;
    end

  always @(posedge clk) if (push & ~main_free) skid_data_reg <= s_data;

  assign s_ready = ready_reg;
  assign m_valid = main_valid_reg;
  assign m_data  = main_data_reg;

endmodule
