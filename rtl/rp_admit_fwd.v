// ============================================================================
// rp_admit_fwd.v : update slot count forwarding select
// ============================================================================
`include "rp_tm_defs.vh"

module rp_admit_fwd #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    // group matches with the slots written now
    input wire match_charge,
    input wire match_ird,
    input wire match_irw,

    // counts as {min, shared, hdrm}
    input  wire [3*($clog2(NUM_CELLS)+1)-1:0] charge_counts,
    input  wire [3*($clog2(NUM_CELLS)+1)-1:0] ird_counts,
    input  wire [3*($clog2(NUM_CELLS)+1)-1:0] irw_counts,
    input  wire [3*($clog2(NUM_CELLS)+1)-1:0] read_counts,
    output wire [3*($clog2(NUM_CELLS)+1)-1:0] counts
);

  // verilator lint_off UNUSEDPARAM
  // The shared width header defines more than this module uses.
  `include "rp_tm_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam COUNTS_W = 3 * CNT_W;

  // Same priority as the group write
  wire take_charge = match_charge;
  wire take_ird = ~take_charge & match_ird;
  wire take_irw = ~take_charge & ~take_ird & match_irw;
  wire keep = ~take_charge & ~take_ird & ~take_irw;

  assign counts = ({COUNTS_W{take_charge}} & charge_counts) |
                  ({COUNTS_W{take_ird}} & ird_counts) |
                  ({COUNTS_W{take_irw}} & irw_counts) |
                  ({COUNTS_W{keep}} & read_counts);

endmodule
