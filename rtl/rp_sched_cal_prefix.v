// ============================================================================
// rp_sched_cal_prefix.v : OR of all lower bits, in groups
// ============================================================================
module rp_sched_cal_prefix #(
    parameter GROUP  = 8,
    parameter GROUPS = 8
) (
    input  wire [GROUP*GROUPS-1:0] bits,
    output reg  [GROUP*GROUPS-1:0] below
);

  // ==========================================================================
  // Lower bits in the group, then lower groups
  // ==========================================================================
  reg     [ GROUP-1:0] slice;
  reg     [ GROUP-1:0] lower;
  reg     [GROUPS-1:0] group_any;
  reg     [GROUPS-1:0] group_lower;
  reg     [GROUPS-1:0] group_below;
  integer              g;
  integer              i;

  always @* begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_any[g] = |bits[g*GROUP+:GROUP];
    end

    for (g = 0; g < GROUPS; g = g + 1) begin
      for (i = 0; i < GROUPS; i = i + 1) group_lower[i] = i < g;
      group_below[g] = |(group_any & group_lower);
    end

    for (g = 0; g < GROUPS; g = g + 1) begin
      slice = bits[g*GROUP+:GROUP];
      for (i = 0; i < GROUP; i = i + 1) begin
        lower = low_mask(i);
        below[g*GROUP+i] = group_below[g] | (|(slice & lower));
      end
    end
  end

  function automatic [GROUP-1:0] low_mask;
    input integer count;
    integer b;
    begin
      for (b = 0; b < GROUP; b = b + 1) low_mask[b] = b < count;
    end
  endfunction

endmodule
