// ============================================================================
// rp_admit_rel.v : ingress group release and charge
// ============================================================================
`include "rp_tm_defs.vh"

module rp_admit_rel #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    input  wire [$clog2(NUM_CELLS):0] cur_min,
    input  wire [$clog2(NUM_CELLS):0] cur_shared,
    input  wire [$clog2(NUM_CELLS):0] cur_hdrm,
    input  wire [      `RP_NCELL_W:0] rel_cells,
    input  wire [    `RP_NCELL_W-1:0] add_min,
    input  wire [    `RP_NCELL_W-1:0] add_shared,
    input  wire [    `RP_NCELL_W-1:0] add_hdrm,
    output wire [$clog2(NUM_CELLS):0] next_min,
    output wire [$clog2(NUM_CELLS):0] next_shared,
    output wire [$clog2(NUM_CELLS):0] next_hdrm,
    output wire [      `RP_NCELL_W:0] shared_rel
);

  // verilator lint_off UNUSEDPARAM
  // The shared width header defines more than this module uses.
  `include "rp_tm_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam REL_W = `RP_NCELL_W + 1;
  localparam ARITH_W = ((CNT_W > REL_W) ? CNT_W : REL_W) + 1;

  // ==========================================================================
  // Operands
  // ==========================================================================
  wire [ARITH_W-1:0] min_w = {{(ARITH_W - CNT_W) {1'b0}}, cur_min};
  wire [ARITH_W-1:0] shared_w = {{(ARITH_W - CNT_W) {1'b0}}, cur_shared};
  wire [ARITH_W-1:0] hdrm_w = {{(ARITH_W - CNT_W) {1'b0}}, cur_hdrm};
  wire [ARITH_W-1:0] rel_w = {{(ARITH_W - REL_W) {1'b0}}, rel_cells};
  wire [ARITH_W-1:0] min_add = {{(ARITH_W - `RP_NCELL_W) {1'b0}}, add_min};
  wire [ARITH_W-1:0] shared_add = {{(ARITH_W - `RP_NCELL_W) {1'b0}}, add_shared};
  wire [ARITH_W-1:0] hdrm_add = {{(ARITH_W - `RP_NCELL_W) {1'b0}}, add_hdrm};

  // ==========================================================================
  // Release split
  // ==========================================================================
  // The split looks only at the low bits of each count, because a release is
  // at most two packets. The wide sums below are formed in parallel with it.
  wire hdrm_covers = (hdrm_w >= rel_w);
  wire [REL_W-1:0] hdrm_short = rel_cells - hdrm_w[REL_W-1:0];
  wire shared_covers = (shared_w >= {{(ARITH_W - REL_W) {1'b0}}, hdrm_short});
  wire [REL_W-1:0] shared_short = hdrm_short - shared_w[REL_W-1:0];
  wire min_covers = (min_w >= {{(ARITH_W - REL_W) {1'b0}}, shared_short});
  wire min_untouched = hdrm_covers | shared_covers;

  // ==========================================================================
  // New counts
  // ==========================================================================
  wire [ARITH_W-1:0] hdrm_left = hdrm_w - rel_w + hdrm_add;
  wire [ARITH_W-1:0] shared_kept = shared_w + shared_add;
  wire [ARITH_W-1:0] shared_left = shared_w + hdrm_w - rel_w + shared_add;
  wire [ARITH_W-1:0] min_kept = min_w + min_add;
  wire [ARITH_W-1:0] min_left = min_w + shared_w + hdrm_w - rel_w + min_add;

  // The picks are AND-OR selects rather than muxes, so synthesis keeps every
  // sum in parallel with the split instead of sharing one adder behind it.
  wire shared_take_left = ~hdrm_covers & shared_covers;
  wire shared_take_add = ~hdrm_covers & ~shared_covers;
  wire min_take_left = ~min_untouched & min_covers;
  wire min_take_add = ~min_untouched & ~min_covers;

  // verilator lint_off UNUSEDSIGNAL
  // Counts stay below 2^CNT_W, so the top bits of the sums are zero.
  wire [ARITH_W-1:0] hdrm_sum = ({ARITH_W{hdrm_covers}} & hdrm_left) |
                                ({ARITH_W{~hdrm_covers}} & hdrm_add);
  wire [ARITH_W-1:0] shared_sum = ({ARITH_W{hdrm_covers}} & shared_kept) |
                                  ({ARITH_W{shared_take_left}} & shared_left) |
                                  ({ARITH_W{shared_take_add}} & shared_add);
  wire [ARITH_W-1:0] min_sum = ({ARITH_W{min_untouched}} & min_kept) |
                               ({ARITH_W{min_take_left}} & min_left) |
                               ({ARITH_W{min_take_add}} & min_add);
  // verilator lint_on UNUSEDSIGNAL

  assign next_hdrm = hdrm_sum[CNT_W-1:0];
  assign next_shared = shared_sum[CNT_W-1:0];
  assign next_min = min_sum[CNT_W-1:0];

  assign shared_rel = hdrm_covers ? {REL_W{1'b0}} :
                      shared_covers ? hdrm_short : shared_w[REL_W-1:0];

endmodule
