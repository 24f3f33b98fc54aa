// ============================================================================
// rp_admit_grp_chk.sv : admission group counter assertions
// ============================================================================
`include "rp_tm_defs.vh"

module rp_admit_grp_chk #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic                                                    ird_valid,
    input logic                                                    ird_up_valid,
    input logic [              $clog2(NUM_PORTS*`RP_NUM_PRIO)-1:0] ird_up_grp,
    input logic [                                 `RP_NCELL_W-1:0] ird_cells,
    input logic                                                    irw_up_valid,
    input logic [              $clog2(NUM_PORTS*`RP_NUM_PRIO)-1:0] irw_up_grp,
    input logic [                                 `RP_NCELL_W-1:0] irw_up_cells,
    input logic                                                    charge_slot,
    input logic                                                    ird_slot,
    input logic                                                    irw_slot,
    input logic [              $clog2(NUM_PORTS*`RP_NUM_PRIO)-1:0] charge_grp,
    input logic [                             $clog2(NUM_CELLS):0] chg_cur_min,
    input logic [                             $clog2(NUM_CELLS):0] chg_cur_shared,
    input logic [                             $clog2(NUM_CELLS):0] chg_cur_hdrm,
    input logic [                             $clog2(NUM_CELLS):0] ird_cur_min,
    input logic [                             $clog2(NUM_CELLS):0] ird_cur_shared,
    input logic [                             $clog2(NUM_CELLS):0] ird_cur_hdrm,
    input logic [                             $clog2(NUM_CELLS):0] irw_cur_min,
    input logic [                             $clog2(NUM_CELLS):0] irw_cur_shared,
    input logic [                             $clog2(NUM_CELLS):0] irw_cur_hdrm,
    input logic [NUM_PORTS*`RP_NUM_PRIO*($clog2(NUM_CELLS)+1)-1:0] min_used_reg,
    input logic [NUM_PORTS*`RP_NUM_PRIO*($clog2(NUM_CELLS)+1)-1:0] shared_used_reg,
    input logic [NUM_PORTS*`RP_NUM_PRIO*($clog2(NUM_CELLS)+1)-1:0] hdrm_used_reg,
    input logic [                             $clog2(NUM_CELLS):0] shared_total_reg,
    input logic [                                   `RP_NCELL_W:0] shared_pend_reg
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SUM_W = CNT_W + 10;

  // ==========================================================================
  // Shared pool
  // ==========================================================================
  logic [SUM_W-1:0] shared_sum;

  always_comb begin
    shared_sum = '0;
    for (int g = 0; g < NUM_PG; g++)
    shared_sum = shared_sum + SUM_W'(shared_used_reg[g*CNT_W+:CNT_W]);
  end

  // Shared cells released in the last cycle leave the total one cycle late.
  a_shared_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      shared_sum + SUM_W'(shared_pend_reg) == SUM_W'(shared_total_reg))
  else
    $error(
        "rp_admit: shared_total %0d less %0d pending differs from the group sum %0d",
        shared_total_reg,
        shared_pend_reg,
        shared_sum
    );

  // ==========================================================================
  // Update stage slots
  // ==========================================================================
  // Slots of one cycle never write one group
  a_slot_charge_ird :
  assert property (@(posedge clk) disable iff (!rst_n)
      charge_slot && ird_slot |-> charge_grp != ird_up_grp)
  else $error("rp_admit: charge and ird release both write group %0d", charge_grp);

  a_slot_charge_irw :
  assert property (@(posedge clk) disable iff (!rst_n)
      charge_slot && irw_slot |-> charge_grp != irw_up_grp)
  else $error("rp_admit: charge and irw release both write group %0d", charge_grp);

  a_slot_ird_irw :
  assert property (@(posedge clk) disable iff (!rst_n)
      ird_slot && irw_slot |-> ird_up_grp != irw_up_grp)
  else $error("rp_admit: both releases write group %0d", ird_up_grp);

  // Every slot works on the stored counts of its group, forwarded or read, so
  // no write of the last cycle is lost or applied twice.
  a_fwd_charge :
  assert property (@(posedge clk) disable iff (!rst_n)
      charge_slot |-> chg_cur_min == min_used_reg[charge_grp*CNT_W+:CNT_W] &&
      chg_cur_shared == shared_used_reg[charge_grp*CNT_W+:CNT_W] &&
      chg_cur_hdrm == hdrm_used_reg[charge_grp*CNT_W+:CNT_W])
  else $error("rp_admit: charge slot counts differ from group %0d", charge_grp);

  a_fwd_ird :
  assert property (@(posedge clk) disable iff (!rst_n)
      ird_slot |-> ird_cur_min == min_used_reg[ird_up_grp*CNT_W+:CNT_W] &&
      ird_cur_shared == shared_used_reg[ird_up_grp*CNT_W+:CNT_W] &&
      ird_cur_hdrm == hdrm_used_reg[ird_up_grp*CNT_W+:CNT_W])
  else $error("rp_admit: ird slot counts differ from group %0d", ird_up_grp);

  a_fwd_irw :
  assert property (@(posedge clk) disable iff (!rst_n)
      irw_slot |-> irw_cur_min == min_used_reg[irw_up_grp*CNT_W+:CNT_W] &&
      irw_cur_shared == shared_used_reg[irw_up_grp*CNT_W+:CNT_W] &&
      irw_cur_hdrm == hdrm_used_reg[irw_up_grp*CNT_W+:CNT_W])
  else $error("rp_admit: irw slot counts differ from group %0d", irw_up_grp);

  // ==========================================================================
  // Counter range
  // ==========================================================================
  // A release never exceeds what it releases from, and a count never falls
  // below its previous value less its release, so a wrap either way is caught.
  logic first_cycle;
  logic [`RP_NCELL_W-1:0] ird_up_cells;

  always_ff @(posedge clk) if (ird_valid) ird_up_cells <= ird_cells;

  always_ff @(posedge clk) first_cycle <= !rst_n;

  for (genvar g = 0; g < NUM_PG; g++) begin : g_grp
    wire [SUM_W-1:0] used = SUM_W'(min_used_reg[g*CNT_W+:CNT_W]) +
                            SUM_W'(shared_used_reg[g*CNT_W+:CNT_W]) +
                            SUM_W'(hdrm_used_reg[g*CNT_W+:CNT_W]);
    wire [SUM_W-1:0] rel = ((ird_up_valid && ird_up_grp == PGI_W'(g)) ?
                            SUM_W'(ird_up_cells) : '0) +
                           ((irw_up_valid && irw_up_grp == PGI_W'(g)) ?
                            SUM_W'(irw_up_cells) : '0);

    logic [SUM_W-1:0] floor_used;

    always_ff @(posedge clk) floor_used <= (rel <= used) ? used - rel : '0;

    a_grp_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) rel <= used)
    else $error("rp_admit: group %0d releases %0d of %0d cells", g, rel, used);

    a_grp_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) !first_cycle |-> used >= floor_used)
    else $error("rp_admit: group %0d count wrapped to %0d", g, used);
  end

endmodule

bind rp_admit_grp rp_admit_grp_chk #(
    .NUM_PORTS      (NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT),
    .CLASS_GROUPS   (CLASS_GROUPS),
    .NUM_CELLS      (NUM_CELLS),
    .COPY_ENTRIES   (COPY_ENTRIES)
) u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ird_valid       (ird_valid_reg),
    .ird_up_valid    (ird_up_valid_reg),
    .ird_up_grp      (ird_up_grp_reg),
    .ird_cells       (ird_cells_reg),
    .irw_up_valid    (irw_up_valid_reg),
    .irw_up_grp      (irw_up_grp_reg),
    .irw_up_cells    (irw_up_cells_reg),
    .charge_slot     (charge_slot),
    .ird_slot        (ird_slot),
    .irw_slot        (irw_slot),
    .charge_grp      (charge_grp),
    .chg_cur_min     (chg_op_min_reg),
    .chg_cur_shared  (chg_op_shared_reg),
    .chg_cur_hdrm    (chg_op_hdrm_reg),
    .ird_cur_min     (ird_op_min_reg),
    .ird_cur_shared  (ird_op_shared_reg),
    .ird_cur_hdrm    (ird_op_hdrm_reg),
    .irw_cur_min     (irw_op_min_reg),
    .irw_cur_shared  (irw_op_shared_reg),
    .irw_cur_hdrm    (irw_op_hdrm_reg),
    .min_used_reg    (min_used_reg),
    .shared_used_reg (shared_used_reg),
    .hdrm_used_reg   (hdrm_used_reg),
    .shared_total_reg(shared_total_reg),
    .shared_pend_reg (shared_pend_reg)
);
