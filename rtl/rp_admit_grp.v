// ============================================================================
// rp_admit_grp.v : ingress group counters and shared pool total
// ============================================================================
`include "rp_tm_defs.vh"

module rp_admit_grp #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    input wire clk,
    input wire rst_n,

    // releases
    input wire                         ird_valid,
    input wire [$clog2(NUM_PORTS)-1:0] ird_port,
    input wire [         `RP_PG_W-1:0] ird_pg,
    input wire [      `RP_NCELL_W-1:0] ird_cells,
    input wire                         irw_valid,
    input wire [$clog2(NUM_PORTS)-1:0] irw_port,
    input wire [         `RP_PG_W-1:0] irw_pg,
    input wire [      `RP_NCELL_W-1:0] irw_cells,

    // decision stage
    input  wire                                      advance,
    input  wire                                      pre_valid,
    input  wire [$clog2(NUM_PORTS*`RP_NUM_PRIO)-1:0] pre_grp,
    input  wire [        NUM_PORTS*`RP_NUM_PRIO-1:0] pre_sel_min,
    input  wire [        NUM_PORTS*`RP_NUM_PRIO-1:0] pre_sel_shared,
    input  wire [        NUM_PORTS*`RP_NUM_PRIO-1:0] pre_sel_hdrm,
    output wire [               $clog2(NUM_CELLS):0] cur_min,
    output wire [               $clog2(NUM_CELLS):0] cur_shared,
    output wire [               $clog2(NUM_CELLS):0] cur_hdrm,

    // commit stage charge
    input wire                                      commit_live,
    input wire                                      commit_fire,
    input wire [$clog2(NUM_PORTS*`RP_NUM_PRIO)-1:0] charge_grp,
    input wire [        NUM_PORTS*`RP_NUM_PRIO-1:0] charge_sel,
    input wire [                   `RP_NCELL_W-1:0] charge_min,
    input wire [                   `RP_NCELL_W-1:0] charge_shared,
    input wire [                   `RP_NCELL_W-1:0] charge_hdrm,

    // counts
    output wire [NUM_PORTS*`RP_NUM_PRIO*($clog2(NUM_CELLS)+1)-1:0] shared_used,
    output wire [NUM_PORTS*`RP_NUM_PRIO*($clog2(NUM_CELLS)+1)-1:0] hdrm_used,
    output wire [                             $clog2(NUM_CELLS):0] shared_total
);

  // verilator lint_off UNUSEDPARAM
  // The shared width header defines more than this module uses.
  `include "rp_tm_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam NCELL_W = `RP_NCELL_W;
  localparam REL_W = NCELL_W + 1;
  localparam ARITH_W = ((CNT_W > REL_W) ? CNT_W : REL_W) + 1;
  localparam COUNTS_W = 3 * CNT_W;

  integer g;
  genvar gp;

  // ==========================================================================
  // Counter state
  // ==========================================================================
  reg [NUM_PG*CNT_W-1:0] min_used_reg;
  reg [NUM_PG*CNT_W-1:0] shared_used_reg;
  reg [NUM_PG*CNT_W-1:0] hdrm_used_reg;
  reg [       CNT_W-1:0] shared_total_reg;
  reg [       REL_W-1:0] shared_pend_reg;

  assign shared_used  = shared_used_reg;
  assign hdrm_used    = hdrm_used_reg;
  assign shared_total = shared_total_reg;

  // ==========================================================================
  // Release capture
  // ==========================================================================
  reg                ird_valid_reg;
  reg  [  PGI_W-1:0] ird_grp_reg;
  reg  [NCELL_W-1:0] ird_cells_reg;
  reg  [ NUM_PG-1:0] ird_sel_reg;
  reg                irw_valid_reg;
  reg  [  PGI_W-1:0] irw_grp_reg;
  reg  [NCELL_W-1:0] irw_cells_reg;
  reg  [ NUM_PG-1:0] irw_sel_reg;

  wire [ NUM_PG-1:0] ird_sel_next;
  wire [ NUM_PG-1:0] irw_sel_next;

  generate
    for (gp = 0; gp < NUM_PG; gp = gp + 1) begin : g_rel_sel
      assign ird_sel_next[gp] = ({ird_port, ird_pg} == gp);
      assign irw_sel_next[gp] = ({irw_port, irw_pg} == gp);
    end
  endgenerate

  always @(posedge clk)
    if (!rst_n) begin
      ird_valid_reg <= 1'b0;
      irw_valid_reg <= 1'b0;
    end else if (ird_valid | irw_valid | ird_valid_reg | irw_valid_reg) begin
      ird_valid_reg <= ird_valid;
      irw_valid_reg <= irw_valid;
    end

  always @(posedge clk)
    if (ird_valid) begin
      ird_grp_reg   <= {ird_port, ird_pg};
      ird_cells_reg <= ird_cells;
      ird_sel_reg   <= ird_sel_next;
    end

  always @(posedge clk)
    if (irw_valid) begin
      irw_grp_reg   <= {irw_port, irw_pg};
      irw_cells_reg <= irw_cells;
      irw_sel_reg   <= irw_sel_next;
    end

  // ==========================================================================
  // Read stage
  // ==========================================================================
  // Decision read, which also supplies the charge slot its counts
  reg [CNT_W-1:0] rd_min, rd_shared, rd_hdrm;
  reg [CNT_W-1:0] ird_rd_min, ird_rd_shared, ird_rd_hdrm;
  reg [CNT_W-1:0] irw_rd_min, irw_rd_shared, irw_rd_hdrm;

  always @(*) begin
    rd_min    = {CNT_W{1'b0}};
    rd_shared = {CNT_W{1'b0}};
    rd_hdrm   = {CNT_W{1'b0}};
    ird_rd_min    = {CNT_W{1'b0}};
    ird_rd_shared = {CNT_W{1'b0}};
    ird_rd_hdrm   = {CNT_W{1'b0}};
    irw_rd_min    = {CNT_W{1'b0}};
    irw_rd_shared = {CNT_W{1'b0}};
    irw_rd_hdrm   = {CNT_W{1'b0}};
    for (g = 0; g < NUM_PG; g = g + 1) begin
      rd_min = rd_min | (min_used_reg[g*CNT_W+:CNT_W] & {CNT_W{pre_sel_min[g]}});
      rd_shared = rd_shared | (shared_used_reg[g*CNT_W+:CNT_W] & {CNT_W{pre_sel_shared[g]}});
      rd_hdrm = rd_hdrm | (hdrm_used_reg[g*CNT_W+:CNT_W] & {CNT_W{pre_sel_hdrm[g]}});
      ird_rd_min = ird_rd_min | (min_used_reg[g*CNT_W+:CNT_W] & {CNT_W{ird_sel_reg[g]}});
      ird_rd_shared = ird_rd_shared | (shared_used_reg[g*CNT_W+:CNT_W] & {CNT_W{ird_sel_reg[g]}});
      ird_rd_hdrm = ird_rd_hdrm | (hdrm_used_reg[g*CNT_W+:CNT_W] & {CNT_W{ird_sel_reg[g]}});
      irw_rd_min = irw_rd_min | (min_used_reg[g*CNT_W+:CNT_W] & {CNT_W{irw_sel_reg[g]}});
      irw_rd_shared = irw_rd_shared | (shared_used_reg[g*CNT_W+:CNT_W] & {CNT_W{irw_sel_reg[g]}});
      irw_rd_hdrm = irw_rd_hdrm | (hdrm_used_reg[g*CNT_W+:CNT_W] & {CNT_W{irw_sel_reg[g]}});
    end
  end

  assign cur_min    = rd_min;
  assign cur_shared = rd_shared;
  assign cur_hdrm   = rd_hdrm;

  // ==========================================================================
  // Update stage registers
  // ==========================================================================
  reg                ird_up_valid_reg;
  reg  [  PGI_W-1:0] ird_up_grp_reg;
  reg  [ NUM_PG-1:0] ird_up_sel_reg;
  reg  [  CNT_W-1:0] ird_op_min_reg;
  reg  [  CNT_W-1:0] ird_op_shared_reg;
  reg  [  CNT_W-1:0] ird_op_hdrm_reg;
  reg                irw_up_valid_reg;
  reg  [  PGI_W-1:0] irw_up_grp_reg;
  reg  [NCELL_W-1:0] irw_up_cells_reg;
  reg  [ NUM_PG-1:0] irw_up_sel_reg;
  reg  [  CNT_W-1:0] irw_op_min_reg;
  reg  [  CNT_W-1:0] irw_op_shared_reg;
  reg  [  CNT_W-1:0] irw_op_hdrm_reg;
  reg  [  CNT_W-1:0] chg_op_min_reg;
  reg  [  CNT_W-1:0] chg_op_shared_reg;
  reg  [  CNT_W-1:0] chg_op_hdrm_reg;
  reg                irw_on_ird_reg;
  reg                ird_at_charge_reg;
  reg                irw_at_charge_reg;
  reg  [  REL_W-1:0] ird_rel_reg;
  reg  [  REL_W-1:0] charge_rel_reg;

  // ==========================================================================
  // Update stage: merges
  // ==========================================================================
  // A release that lands on a group already held by a slot is merged into that
  // slot. The group write below takes the charge slot first, then ird, then
  // irw, which is the merge order, so its enables need no merge flags.
  wire               ird_on_charge = ird_up_valid_reg & commit_live & ird_at_charge_reg;
  wire               irw_on_charge = irw_up_valid_reg & commit_live & irw_at_charge_reg;

  wire               charge_slot = commit_live;
  wire               ird_slot = ird_up_valid_reg & ~ird_on_charge;
  wire               irw_slot = irw_up_valid_reg & ~irw_on_charge & ~irw_on_ird_reg;

  // The merged release sums are formed in the read stage. charge_rel_reg
  // assumes a live charge and is used only with one.
  wire [  REL_W-1:0] irw_rel = {1'b0, irw_up_cells_reg};

  // ==========================================================================
  // Update stage: release split and charge
  // ==========================================================================
  wire [CNT_W-1:0] kept_min, kept_shared, kept_hdrm, charged_min, charged_shared, charged_hdrm;
  wire [CNT_W-1:0] ird_next_min, ird_next_shared, ird_next_hdrm;
  wire [CNT_W-1:0] irw_next_min, irw_next_shared, irw_next_hdrm;
  wire [REL_W-1:0] charge_shared_rel, ird_shared_rel, irw_shared_rel;

  // verilator lint_off UNUSEDSIGNAL
  // The release split does not depend on the charge, so u_rel_kept supplies it.
  wire [REL_W-1:0] charged_shared_rel;
  // verilator lint_on UNUSEDSIGNAL

  rp_admit_rel #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_rel_kept (
      .cur_min    (chg_op_min_reg),
      .cur_shared (chg_op_shared_reg),
      .cur_hdrm   (chg_op_hdrm_reg),
      .rel_cells  (charge_rel_reg),
      .add_min    ({NCELL_W{1'b0}}),
      .add_shared ({NCELL_W{1'b0}}),
      .add_hdrm   ({NCELL_W{1'b0}}),
      .next_min   (kept_min),
      .next_shared(kept_shared),
      .next_hdrm  (kept_hdrm),
      .shared_rel (charge_shared_rel)
  );

  rp_admit_rel #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_rel_charged (
      .cur_min    (chg_op_min_reg),
      .cur_shared (chg_op_shared_reg),
      .cur_hdrm   (chg_op_hdrm_reg),
      .rel_cells  (charge_rel_reg),
      .add_min    (charge_min),
      .add_shared (charge_shared),
      .add_hdrm   (charge_hdrm),
      .next_min   (charged_min),
      .next_shared(charged_shared),
      .next_hdrm  (charged_hdrm),
      .shared_rel (charged_shared_rel)
  );

  rp_admit_rel #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_rel_ird (
      .cur_min    (ird_op_min_reg),
      .cur_shared (ird_op_shared_reg),
      .cur_hdrm   (ird_op_hdrm_reg),
      .rel_cells  (ird_rel_reg),
      .add_min    ({NCELL_W{1'b0}}),
      .add_shared ({NCELL_W{1'b0}}),
      .add_hdrm   ({NCELL_W{1'b0}}),
      .next_min   (ird_next_min),
      .next_shared(ird_next_shared),
      .next_hdrm  (ird_next_hdrm),
      .shared_rel (ird_shared_rel)
  );

  rp_admit_rel #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_rel_irw (
      .cur_min    (irw_op_min_reg),
      .cur_shared (irw_op_shared_reg),
      .cur_hdrm   (irw_op_hdrm_reg),
      .rel_cells  (irw_rel),
      .add_min    ({NCELL_W{1'b0}}),
      .add_shared ({NCELL_W{1'b0}}),
      .add_hdrm   ({NCELL_W{1'b0}}),
      .next_min   (irw_next_min),
      .next_shared(irw_next_shared),
      .next_hdrm  (irw_next_hdrm),
      .shared_rel (irw_shared_rel)
  );

  // The charged group is written whenever a packet sits in the commit stage,
  // with its kept counts if the packet does not commit. commit_fire settles
  // late, so it selects these values once rather than in every group's enable,
  // and through AND-OR so that the two splits are not merged into one.
  wire [COUNTS_W-1:0] charge_next = ({COUNTS_W{commit_fire}} &
                                     {charged_min, charged_shared, charged_hdrm}) |
                                    ({COUNTS_W{~commit_fire}} & {kept_min, kept_shared, kept_hdrm});
  wire [COUNTS_W-1:0] ird_next = {ird_next_min, ird_next_shared, ird_next_hdrm};
  wire [COUNTS_W-1:0] irw_next = {irw_next_min, irw_next_shared, irw_next_hdrm};

  // ==========================================================================
  // Group write
  // ==========================================================================
  generate
    for (gp = 0; gp < NUM_PG; gp = gp + 1) begin : g_grp
      wire hit_charge = charge_slot & charge_sel[gp];
      wire hit_ird = ird_up_sel_reg[gp];
      wire hit_irw = irw_up_sel_reg[gp];
      wire grp_en = hit_charge | hit_ird | hit_irw;
      wire [COUNTS_W-1:0] counts_next = hit_charge ? charge_next : hit_ird ? ird_next : irw_next;

      always @(posedge clk)
        if (!rst_n) begin
          min_used_reg[gp*CNT_W+:CNT_W]    <= {CNT_W{1'b0}};
          shared_used_reg[gp*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
          hdrm_used_reg[gp*CNT_W+:CNT_W]   <= {CNT_W{1'b0}};
        end else if (grp_en) begin
          {min_used_reg[gp*CNT_W+:CNT_W], shared_used_reg[gp*CNT_W+:CNT_W],
           hdrm_used_reg[gp*CNT_W+:CNT_W]} <= counts_next;
        end
    end
  endgenerate

  // ==========================================================================
  // Read stage: forwarding
  // ==========================================================================
  // A read misses the write of its own cycle, so a slot bound for a group
  // written now takes the written value instead of the read one.
  wire [PGI_W-1:0] charge_grp_next = advance ? pre_grp : charge_grp;

  wire chg_hit_charge = charge_slot & (~advance | (charge_grp == pre_grp));
  wire chg_hit_ird = ird_up_valid_reg & (ird_up_grp_reg == charge_grp_next);
  wire chg_hit_irw = irw_up_valid_reg & (irw_up_grp_reg == charge_grp_next);

  wire ird_hit_charge = charge_slot & (charge_grp == ird_grp_reg);
  wire ird_hit_ird = ird_up_valid_reg & (ird_up_grp_reg == ird_grp_reg);
  wire ird_hit_irw = irw_up_valid_reg & (irw_up_grp_reg == ird_grp_reg);

  wire irw_hit_charge = charge_slot & (charge_grp == irw_grp_reg);
  wire irw_hit_ird = ird_up_valid_reg & (ird_up_grp_reg == irw_grp_reg);
  wire irw_hit_irw = irw_up_valid_reg & (irw_up_grp_reg == irw_grp_reg);

  // The charge slot reads through the decision read when the pipeline moves,
  // and keeps its own counts while it stalls.
  wire [COUNTS_W-1:0] chg_read = advance ? {rd_min, rd_shared, rd_hdrm} :
                                 {chg_op_min_reg, chg_op_shared_reg, chg_op_hdrm_reg};
  wire [COUNTS_W-1:0] ird_read = {ird_rd_min, ird_rd_shared, ird_rd_hdrm};
  wire [COUNTS_W-1:0] irw_read = {irw_rd_min, irw_rd_shared, irw_rd_hdrm};
  wire [COUNTS_W-1:0] chg_op_next;
  wire [COUNTS_W-1:0] ird_op_next;
  wire [COUNTS_W-1:0] irw_op_next;

  rp_admit_fwd #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_fwd_chg (
      .match_charge (chg_hit_charge),
      .match_ird    (chg_hit_ird),
      .match_irw    (chg_hit_irw),
      .charge_counts(charge_next),
      .ird_counts   (ird_next),
      .irw_counts   (irw_next),
      .read_counts  (chg_read),
      .counts       (chg_op_next)
  );

  rp_admit_fwd #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_fwd_ird (
      .match_charge (ird_hit_charge),
      .match_ird    (ird_hit_ird),
      .match_irw    (ird_hit_irw),
      .charge_counts(charge_next),
      .ird_counts   (ird_next),
      .irw_counts   (irw_next),
      .read_counts  (ird_read),
      .counts       (ird_op_next)
  );

  rp_admit_fwd #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_fwd_irw (
      .match_charge (irw_hit_charge),
      .match_ird    (irw_hit_ird),
      .match_irw    (irw_hit_irw),
      .charge_counts(charge_next),
      .ird_counts   (ird_next),
      .irw_counts   (irw_next),
      .read_counts  (irw_read),
      .counts       (irw_op_next)
  );

  // ==========================================================================
  // Read stage: next update stage
  // ==========================================================================
  wire ird_at_charge_next = (ird_grp_reg == charge_grp_next);
  wire irw_at_charge_next = (irw_grp_reg == charge_grp_next);
  wire irw_on_ird_next = irw_valid_reg & ird_valid_reg & (irw_grp_reg == ird_grp_reg);

  wire [REL_W-1:0] ird_cells_w = {1'b0, ird_cells_reg};
  wire [REL_W-1:0] irw_cells_w = {1'b0, irw_cells_reg};
  wire [REL_W-1:0] ird_to_charge = (ird_valid_reg & ird_at_charge_next) ? ird_cells_w :
                                   {REL_W{1'b0}};
  wire [REL_W-1:0] irw_to_charge = (irw_valid_reg & irw_at_charge_next) ? irw_cells_w :
                                   {REL_W{1'b0}};
  wire [REL_W-1:0] charge_rel_next = ird_to_charge + irw_to_charge;
  wire [REL_W-1:0] ird_rel_next = ird_cells_w + (irw_on_ird_next ? irw_cells_w : {REL_W{1'b0}});

  always @(posedge clk)
    if (!rst_n) begin
      ird_up_valid_reg <= 1'b0;
      irw_up_valid_reg <= 1'b0;
      irw_on_ird_reg   <= 1'b0;
      ird_up_sel_reg   <= {NUM_PG{1'b0}};
      irw_up_sel_reg   <= {NUM_PG{1'b0}};
      charge_rel_reg   <= {REL_W{1'b0}};
    end else if (ird_valid_reg | irw_valid_reg | ird_up_valid_reg | irw_up_valid_reg) begin
      ird_up_valid_reg <= ird_valid_reg;
      irw_up_valid_reg <= irw_valid_reg;
      irw_on_ird_reg   <= irw_on_ird_next;
      ird_up_sel_reg   <= ird_valid_reg ? ird_sel_reg : {NUM_PG{1'b0}};
      irw_up_sel_reg   <= irw_valid_reg ? irw_sel_reg : {NUM_PG{1'b0}};
      charge_rel_reg   <= charge_rel_next;
    end

  always @(posedge clk)
    if (ird_valid_reg) begin
      ird_up_grp_reg                                       <= ird_grp_reg;
      {ird_op_min_reg, ird_op_shared_reg, ird_op_hdrm_reg} <= ird_op_next;
      ird_at_charge_reg                                    <= ird_at_charge_next;
      ird_rel_reg                                          <= ird_rel_next;
    end

  always @(posedge clk)
    if (irw_valid_reg) begin
      irw_up_grp_reg    <= irw_grp_reg;
      irw_up_cells_reg  <= irw_cells_reg;
      {irw_op_min_reg, irw_op_shared_reg, irw_op_hdrm_reg} <= irw_op_next;
      irw_at_charge_reg <= irw_at_charge_next;
    end

  wire chg_load = (advance & pre_valid) | charge_slot;

  always @(posedge clk)
    if (chg_load) begin
      {chg_op_min_reg, chg_op_shared_reg, chg_op_hdrm_reg} <= chg_op_next;
    end

  // ==========================================================================
  // Shared pool total
  // ==========================================================================
  // Released shared cells wait one cycle in shared_pend_reg before they leave
  // shared_total_reg, which keeps the release split off the total's adder.
  // Decisions compare with shared_total_reg as it stands, pending cells
  // included. A cycle releases at most one packet from each ingress release
  // channel, which REL_W bits hold.
  wire [REL_W-1:0] charge_sr = charge_slot ? charge_shared_rel : {REL_W{1'b0}};
  wire [REL_W-1:0] ird_sr = ird_slot ? ird_shared_rel : {REL_W{1'b0}};
  wire [REL_W-1:0] irw_sr = irw_slot ? irw_shared_rel : {REL_W{1'b0}};
  wire [REL_W-1:0] shared_rel_sum = charge_sr + ird_sr + irw_sr;
  wire pend_en = ird_up_valid_reg | irw_up_valid_reg | (shared_pend_reg != {REL_W{1'b0}});

  always @(posedge clk)
    if (!rst_n) shared_pend_reg <= {REL_W{1'b0}};
    else if (pend_en) shared_pend_reg <= shared_rel_sum;

  wire [ARITH_W-1:0] total_w = {{(ARITH_W - CNT_W) {1'b0}}, shared_total_reg};
  wire [ARITH_W-1:0] pend_w = {{(ARITH_W - REL_W) {1'b0}}, shared_pend_reg};
  wire [ARITH_W-1:0] total_charge = {{(ARITH_W - NCELL_W) {1'b0}}, charge_shared};

  // Both sums are formed before the copy check settles commit_fire, which then
  // only drives the final select.
  // verilator lint_off UNUSEDSIGNAL
  // Counts stay below 2^CNT_W, so the top bits of the sums are zero.
  wire [ARITH_W-1:0] total_kept = total_w - pend_w;
  wire [ARITH_W-1:0] total_charged = total_w + total_charge - pend_w;
  wire [ARITH_W-1:0] total_next = ({ARITH_W{commit_fire}} & total_charged) |
                                  ({ARITH_W{~commit_fire}} & total_kept);
  // verilator lint_on UNUSEDSIGNAL

  wire charge_total = commit_fire & (charge_shared != {NCELL_W{1'b0}});
  wire total_en = charge_total | (shared_pend_reg != {REL_W{1'b0}});

  always @(posedge clk)
    if (!rst_n) shared_total_reg <= {CNT_W{1'b0}};
    else if (total_en) shared_total_reg <= total_next[CNT_W-1:0];

endmodule
