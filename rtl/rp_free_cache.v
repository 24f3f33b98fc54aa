// ============================================================================
// rp_free_cache.v : free-list cache spilled and refilled in pairs
// ============================================================================

module rp_free_cache #(
    parameter WIDTH = 14
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               pop,
    input  wire               refill,
    input  wire [2*WIDTH-1:0] refill_pair,
    input  wire               rel0_valid,
    input  wire [  WIDTH-1:0] rel0_entry,
    input  wire               rel1_valid,
    input  wire [  WIDTH-1:0] rel1_entry,
    output wire               any,
    output wire [  WIDTH-1:0] top,
    output wire               spill,
    output wire [2*WIDTH-1:0] spill_pair,
    output wire               refill_room
);

  // ==========================================================================
  // Parameters
  // ==========================================================================
  // verilog_format: off
  localparam DEPTH   = 8;
  localparam CNT_W   = 4;
  localparam INDEX_W = 3;
  // verilog_format: on

  // A refill leaves at most four entries, below the spill level, so an idle
  // list never moves one pair back and forth. Two releases and a refill in
  // one cycle still fit the eight entries.
  localparam [CNT_W-1:0] SPILL_AT = 6;
  localparam [CNT_W-1:0] REFILL_AT = 2;

  // ==========================================================================
  // State
  // ==========================================================================
  reg  [  WIDTH-1:0] entry_reg                                                [0:DEPTH-1];
  reg  [  CNT_W-1:0] count_reg;
  reg                refill_pend_reg;

  wire [INDEX_W-1:0] top_slot = count_reg[INDEX_W-1:0] - 1'b1;
  wire [  CNT_W-1:0] count_ahead = count_reg + {2'b00, refill_pend_reg, 1'b0};

  assign any         = (count_reg != {CNT_W{1'b0}});
  assign top         = entry_reg[top_slot];
  assign spill       = (count_reg >= SPILL_AT);
  assign spill_pair  = {entry_reg[1], entry_reg[0]};
  assign refill_room = (count_ahead <= REFILL_AT);

  always @(posedge clk)
    if (!rst_n) refill_pend_reg <= 1'b0;
    else if (refill | refill_pend_reg) refill_pend_reg <= refill;

  // ==========================================================================
  // Update
  // ==========================================================================
  // A spill takes the two bottom entries and shifts the rest down while the
  // pop takes the top one. The refill pair and then the releases are stacked
  // above what is left.
  wire [CNT_W-1:0] shift = {2'b00, spill, 1'b0};
  wire [CNT_W-1:0] base = count_reg - shift - {{(CNT_W - 1) {1'b0}}, pop};
  wire [CNT_W-1:0] refill_n = {2'b00, refill_pend_reg, 1'b0};
  wire [CNT_W-1:0] rel0_at = base + refill_n;
  wire [CNT_W-1:0] rel1_at = rel0_at + {{(CNT_W - 1) {1'b0}}, rel0_valid};
  wire [CNT_W-1:0] count_next = rel1_at + {{(CNT_W - 1) {1'b0}}, rel1_valid};

  wire count_en = pop | rel0_valid | rel1_valid | spill | refill_pend_reg;

  always @(posedge clk)
    if (!rst_n) count_reg <= {CNT_W{1'b0}};
    else if (count_en) count_reg <= count_next;

  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_entry
      localparam [CNT_W-1:0] SLOT = i;

      wire             keep = (SLOT < base);
      wire             put_r0 = refill_pend_reg & (SLOT == base);
      wire             put_r1 = refill_pend_reg & (SLOT == base + 1'b1);
      wire             put_p0 = rel0_valid & (SLOT == rel0_at);
      wire             put_p1 = rel1_valid & (SLOT == rel1_at);

      wire [WIDTH-1:0] shifted;
      if (i + 2 < DEPTH) begin : g_shift
        assign shifted = entry_reg[i+2];
      end else begin : g_top
        assign shifted = entry_reg[i];
      end

      wire slot_en = (keep & spill) | put_r0 | put_r1 | put_p0 | put_p1;
      wire [WIDTH-1:0] slot_next = put_p1 ? rel1_entry :
                                   put_p0 ? rel0_entry :
                                   put_r1 ? refill_pair[2*WIDTH-1:WIDTH] :
                                   put_r0 ? refill_pair[WIDTH-1:0] : shifted;

      always @(posedge clk) if (slot_en) entry_reg[i] <= slot_next;
    end
  endgenerate

endmodule
