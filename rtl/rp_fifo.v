// ============================================================================
// rp_fifo.v : flop FIFO with first-word fall-through
// ============================================================================

module rp_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [          WIDTH-1:0] s_data,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  // verilog_format: off
  localparam               PTR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam               COUNT_W    = $clog2(DEPTH + 1);
  localparam               SLOTS      = 1 << PTR_W;
  localparam [       31:0] LAST_INDEX = DEPTH - 1;
  localparam [       31:0] DEPTH_WORD = DEPTH;
  localparam [  PTR_W-1:0] LAST_PTR   = LAST_INDEX[PTR_W-1:0];
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH_WORD[COUNT_W-1:0];
  // verilog_format: on

  // ==========================================================================
  // Storage
  // ==========================================================================
  wire               push;
  wire               pop;

  reg  [  WIDTH-1:0] mem_reg    [0:SLOTS-1];
  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [COUNT_W-1:0] count_reg;
  reg                full_reg;
  reg                valid_reg;

  assign push = s_valid & ~full_reg;
  assign pop  = valid_reg & m_ready;

  always @(posedge clk) if (push) mem_reg[wr_ptr_reg] <= s_data;

  // ==========================================================================
  // Pointers
  // ==========================================================================
  wire [PTR_W-1:0] wr_ptr_next = (wr_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
  wire [PTR_W-1:0] rd_ptr_next = (rd_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;

  always @(posedge clk)
    if (!rst_n) wr_ptr_reg <= {PTR_W{1'b0}};
    else if (push) wr_ptr_reg <= wr_ptr_next;

  always @(posedge clk)
    if (!rst_n) rd_ptr_reg <= {PTR_W{1'b0}};
    else if (pop) rd_ptr_reg <= rd_ptr_next;

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  wire               count_en = push ^ pop;
  wire [COUNT_W-1:0] count_next = push ? count_reg + 1'b1 : count_reg - 1'b1;

  always @(posedge clk)
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
      full_reg  <= 1'b0;
      valid_reg <= 1'b0;
    end else if (count_en) begin
      count_reg <= count_next;
      full_reg  <= (count_next == FULL_COUNT);
      valid_reg <= (count_next != {COUNT_W{1'b0}});
    end

  assign s_ready = ~full_reg;
  assign m_valid = valid_reg;
  assign m_data  = mem_reg[rd_ptr_reg];
  assign count   = count_reg;

endmodule
