// ============================================================================
// rp_admit_xoff.v : ingress group XOFF levels
// ============================================================================
`include "rp_tm_defs.vh"

module rp_admit_xoff #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    input wire clk,
    input wire rst_n,

    // counts
    input wire [NUM_PORTS*`RP_NUM_PRIO*($clog2(NUM_CELLS)+1)-1:0] shared_used,
    input wire [NUM_PORTS*`RP_NUM_PRIO*($clog2(NUM_CELLS)+1)-1:0] hdrm_used,

    // copy pool
    input wire [NUM_PORTS*`RP_NUM_PRIO-1:0] copy_set,
    input wire                              copy_xon,

    // configuration
    input wire [                          `RP_NUM_PRIO-1:0] cfg_lossless_mask,
    input wire [`RP_NUM_PROFILES*($clog2(NUM_CELLS)+1)-1:0] cfg_prof_xoff,
    input wire [`RP_NUM_PROFILES*($clog2(NUM_CELLS)+1)-1:0] cfg_prof_xon,
    input wire [     NUM_PORTS*`RP_NUM_PRIO*`RP_PROF_W-1:0] cfg_pg_prof,

    // levels
    output wire [NUM_PORTS*`RP_NUM_PRIO-1:0] buf_xoff,
    output wire [NUM_PORTS*`RP_NUM_PRIO-1:0] xoff_level
);

  // verilator lint_off UNUSEDPARAM
  // The shared width header defines more than this module uses.
  `include "rp_tm_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam PROF_W = `RP_PROF_W;

  genvar gp;

  reg  [NUM_PG-1:0] buf_xoff_reg;
  reg  [NUM_PG-1:0] copy_xoff_reg;

  // ==========================================================================
  // Levels
  // ==========================================================================
  // Levels follow the stored counts one cycle later. A decision takes both
  // conditions again on its own view of the counts.
  wire [NUM_PG-1:0] buf_xoff_next;
  wire [NUM_PG-1:0] copy_xoff_next;

  generate
    for (gp = 0; gp < NUM_PG; gp = gp + 1) begin : g_xoff
      wire [PROF_W-1:0] profile = cfg_pg_prof[gp*PROF_W+:PROF_W];
      wire [CNT_W-1:0] xoff_limit = cfg_prof_xoff[profile*CNT_W+:CNT_W];
      wire [CNT_W-1:0] xon_limit = cfg_prof_xon[profile*CNT_W+:CNT_W];
      wire [CNT_W-1:0] shared_count = shared_used[gp*CNT_W+:CNT_W];
      wire hdrm_busy = (hdrm_used[gp*CNT_W+:CNT_W] != {CNT_W{1'b0}});
      wire lossless = cfg_lossless_mask[gp%`RP_NUM_PRIO];
      wire set = (shared_count >= xoff_limit) | hdrm_busy;
      wire clear = (shared_count <= xon_limit) & ~hdrm_busy;

      assign buf_xoff_next[gp]  = lossless & (set | (buf_xoff_reg[gp] & ~clear));
      assign copy_xoff_next[gp] = lossless & (copy_set[gp] | (copy_xoff_reg[gp] & ~copy_xon));

      // Each level has its own enable, so no wide compare gates them all.
      always @(posedge clk)
        if (!rst_n) buf_xoff_reg[gp] <= 1'b0;
        else if (buf_xoff_next[gp] != buf_xoff_reg[gp]) buf_xoff_reg[gp] <= buf_xoff_next[gp];

      always @(posedge clk)
        if (!rst_n) copy_xoff_reg[gp] <= 1'b0;
        else if (copy_xoff_next[gp] != copy_xoff_reg[gp]) copy_xoff_reg[gp] <= copy_xoff_next[gp];
    end
  endgenerate

  assign buf_xoff   = buf_xoff_reg;
  assign xoff_level = buf_xoff_reg | copy_xoff_reg;

endmodule
