// ============================================================================
// rp_admit_copy_chk.sv : admission copy pool assertions
// ============================================================================
`include "rp_tm_defs.vh"

module rp_admit_copy_chk #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [                   1:0] cprel_count,
    input logic [$clog2(COPY_ENTRIES):0] copies_used_reg,
    input logic [$clog2(COPY_ENTRIES):0] copies_free_reg
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  a_copies_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) COPY_CNT_W'(cprel_count) <= copies_used_reg)
  else $error("rp_admit: copy release below zero");

  a_copies_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(copies_used_reg) <= COPY_ENTRIES)
  else $error("rp_admit: %0d copies in use", copies_used_reg);

  a_copies_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(copies_free_reg) + 32'(copies_used_reg) == COPY_ENTRIES)
  else $error("rp_admit: %0d free and %0d used copies", copies_free_reg, copies_used_reg);

endmodule

bind rp_admit_copy rp_admit_copy_chk #(
    .NUM_PORTS      (NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT),
    .CLASS_GROUPS   (CLASS_GROUPS),
    .NUM_CELLS      (NUM_CELLS),
    .COPY_ENTRIES   (COPY_ENTRIES)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cprel_count    (cprel_count_reg),
    .copies_used_reg(copies_used_reg),
    .copies_free_reg(copies_free_reg)
);
