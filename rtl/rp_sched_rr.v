// ============================================================================
// rp_sched_rr.v : rotating first-one search after a pointer
// ============================================================================
module rp_sched_rr #(
    parameter WIDTH   = 4,
    parameter INDEX_W = 2
) (
    input  wire [  WIDTH-1:0] mask,
    input  wire [INDEX_W-1:0] last,
    output wire               found,
    output wire               wrap,
    output reg  [INDEX_W-1:0] index
);

  // ==========================================================================
  // Split at the pointer
  // ==========================================================================
  // Entries after the pointer win. Without one the search wraps to entry 0,
  // which also returns the pointer entry itself when it is the only one set.
  reg     [WIDTH-1:0] after;
  integer             i;

  always @* begin
    for (i = 0; i < WIDTH; i = i + 1) after[i] = i[INDEX_W-1:0] > last;
  end

  wire [WIDTH-1:0] upper = mask & after;

  assign found = |mask;
  assign wrap  = ~|upper;

  // ==========================================================================
  // First one of each half
  // ==========================================================================
  wire [WIDTH-1:0] upper_below;
  wire [WIDTH-1:0] mask_below;

  generate
    if (WIDTH > 1) begin : g_prefix
      reg     [WIDTH-1:0] upper_prefix;
      reg     [WIDTH-1:0] mask_prefix;
      integer             step;

      always @* begin
        upper_prefix = {upper[WIDTH-2:0], 1'b0};
        mask_prefix  = {mask[WIDTH-2:0], 1'b0};
        for (step = 1; step < WIDTH; step = step * 2) begin
          upper_prefix = upper_prefix | (upper_prefix << step);
          mask_prefix  = mask_prefix | (mask_prefix << step);
        end
      end

      assign upper_below = upper_prefix;
      assign mask_below  = mask_prefix;
    end else begin : g_single
      assign upper_below = 1'b0;
      assign mask_below  = 1'b0;
    end
  endgenerate

  wire    [  WIDTH-1:0] upper_first = upper & ~upper_below;
  wire    [  WIDTH-1:0] mask_first = mask & ~mask_below;

  // ==========================================================================
  // Index of the first one
  // ==========================================================================
  // Both halves are encoded before the wrap select, so the select drives the
  // index bits and not every entry.
  reg     [  WIDTH-1:0] upper_bit;
  reg     [  WIDTH-1:0] mask_bit;
  reg     [INDEX_W-1:0] upper_index;
  reg     [INDEX_W-1:0] mask_index;
  integer               b;
  integer               k;

  always @* begin
    for (b = 0; b < INDEX_W; b = b + 1) begin
      for (k = 0; k < WIDTH; k = k + 1) begin
        upper_bit[k] = upper_first[k] & k[b];
        mask_bit[k]  = mask_first[k] & k[b];
      end
      upper_index[b] = |upper_bit;
      mask_index[b]  = |mask_bit;
    end
    index = wrap ? mask_index : upper_index;
  end

endmodule
