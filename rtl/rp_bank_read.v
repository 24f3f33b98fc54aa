// ============================================================================
// rp_bank_read.v : two-cycle answer of a banked RAM read
// ============================================================================

module rp_bank_read #(
    parameter WIDTH    = 38,
    parameter BANK_W   = 3,
    parameter WB_DEPTH = 4
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         go,
    input  wire [           BANK_W-1:0] bank,
    input  wire [         WB_DEPTH-1:0] match,
    input  wire [   WB_DEPTH*WIDTH-1:0] wb_data,
    input  wire [(1<<BANK_W)*WIDTH-1:0] bank_rdata,
    output wire                         rsp_valid,
    output wire [            WIDTH-1:0] rsp_data
);

  // ==========================================================================
  // Buffer hit
  // ==========================================================================
  // A write buffer holds each address at most once, so one slot can match.
  reg     [WIDTH-1:0] hit_data;
  integer             slot;
  always @(*) begin
    hit_data = {WIDTH{1'b0}};
    for (slot = 0; slot < WB_DEPTH; slot = slot + 1) begin
      hit_data = hit_data | ({WIDTH{match[slot]}} & wb_data[slot*WIDTH+:WIDTH]);
    end
  end

  // ==========================================================================
  // Request stage
  // ==========================================================================
  reg              req_valid_reg;
  reg [BANK_W-1:0] req_bank_reg;
  reg              req_hit_reg;
  reg [ WIDTH-1:0] req_data_reg;

  always @(posedge clk)
    if (!rst_n) req_valid_reg <= 1'b0;
    else if (go | req_valid_reg) req_valid_reg <= go;

  always @(posedge clk)
    if (go) begin
      req_bank_reg <= bank;
      req_hit_reg  <= |match;
      req_data_reg <= hit_data;
    end

  // ==========================================================================
  // Answer stage
  // ==========================================================================
  reg             rsp_valid_reg;
  reg [WIDTH-1:0] rsp_data_reg;

  always @(posedge clk)
    if (!rst_n) rsp_valid_reg <= 1'b0;
    else if (req_valid_reg | rsp_valid_reg) rsp_valid_reg <= req_valid_reg;

  always @(posedge clk)
    if (req_valid_reg)
      rsp_data_reg <= req_hit_reg ? req_data_reg : bank_rdata[req_bank_reg*WIDTH+:WIDTH];

  assign rsp_valid = rsp_valid_reg;
  assign rsp_data  = rsp_data_reg;

endmodule
