// ============================================================================
// rp_sched_drr.v : class-group and queue DRR state and pick
// ============================================================================
`include "rp_tm_defs.vh"

module rp_sched_drr #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter PORT_W          = 5,
    parameter GQ_W            = 8,
    parameter GRP_W           = 2,
    parameter SLOT_W          = 1
) (
    input  wire                                               clk,
    input  wire                                               rst_n,
    input  wire                                               eval,
    input  wire [                              NUM_PORTS-1:0] grant,
    input  wire                                               sel_valid,
    input  wire [                                 PORT_W-1:0] sel_port,
    input  wire [              NUM_PORTS*QUEUES_PER_PORT-1:0] q_elig,
    input  wire [              NUM_PORTS*QUEUES_PER_PORT-1:0] q_stoppable,
    input  wire [              NUM_PORTS*QUEUES_PER_PORT-1:0] q_nonempty,
    input  wire [    NUM_PORTS*QUEUES_PER_PORT*`RP_LEN_W-1:0] q_head_len,
    input  wire [                              NUM_PORTS-1:0] port_ready,
    input  wire [NUM_PORTS*QUEUES_PER_PORT*`RP_QUANTUM_W-1:0] cfg_q_quantum,
    input  wire [   NUM_PORTS*CLASS_GROUPS*`RP_QUANTUM_W-1:0] cfg_g_quantum,
    input  wire [                              NUM_PORTS-1:0] cfg_apply,
    output wire                                               pick_valid,
    output wire [                                   GQ_W-1:0] pick_queue,
    output wire [                              NUM_PORTS-1:0] port_picked,
    output wire [                              NUM_PORTS-1:0] port_stuck,
    output wire [NUM_PORTS*QUEUES_PER_PORT*`RP_DEFICIT_W-1:0] q_deficit,
    output wire [   NUM_PORTS*CLASS_GROUPS*`RP_DEFICIT_W-1:0] g_deficit,
    output wire [NUM_PORTS*QUEUES_PER_PORT*`RP_QUANTUM_W-1:0] q_quantum,
    output wire [   NUM_PORTS*CLASS_GROUPS*`RP_QUANTUM_W-1:0] g_quantum,
    output wire [                        NUM_PORTS*GRP_W-1:0] g_ptr,
    output wire [          NUM_PORTS*CLASS_GROUPS*SLOT_W-1:0] q_ptr
);

  localparam NUM_QUEUES = NUM_PORTS * QUEUES_PER_PORT;
  localparam NUM_GROUPS = NUM_PORTS * CLASS_GROUPS;
  localparam QUEUES_PER_GRP = QUEUES_PER_PORT / CLASS_GROUPS;
  localparam NC_QUEUE = QUEUES_PER_PORT - 1;
  localparam QID_W = (QUEUES_PER_PORT > 1) ? $clog2(QUEUES_PER_PORT) : 1;
  localparam DEF_W = `RP_DEFICIT_W;
  localparam QNT_W = `RP_QUANTUM_W;
  localparam LEN_W = `RP_LEN_W;
  localparam [31:0] QPP_32 = QUEUES_PER_PORT;
  localparam [31:0] CG_32 = CLASS_GROUPS;
  localparam [GQ_W-1:0] QPP_G = QPP_32[GQ_W-1:0];
  localparam [GQ_W-1:0] CG_G = CG_32[GQ_W-1:0];

  // ==========================================================================
  // Deficit signs and in-flight holds
  // ==========================================================================
  wire [NUM_QUEUES-1:0] q_pos;
  wire [NUM_GROUPS-1:0] g_pos;

  genvar q;
  genvar g;
  generate
    for (q = 0; q < NUM_QUEUES; q = q + 1) begin : g_qpos
      wire [DEF_W-1:0] value = q_deficit[q*DEF_W+:DEF_W];
      assign q_pos[q] = ~value[DEF_W-1] & |value;
    end
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin : g_gpos
      wire [DEF_W-1:0] value = g_deficit[g*DEF_W+:DEF_W];
      assign g_pos[g] = ~value[DEF_W-1] & |value;
    end
  endgenerate

  wire [      NUM_QUEUES-1:0] q_hold = q_stoppable & q_pos;

  // ==========================================================================
  // Stage 1: step of every port
  // ==========================================================================
  // Every port takes its step alongside the calendar search, from the same
  // cycle's status, and the granted port's step is registered. Stage 2 then
  // only selects operands.
  wire [       NUM_PORTS-1:0] all_nc;
  wire [       NUM_PORTS-1:0] all_pick;
  wire [       NUM_PORTS-1:0] all_g_fill;
  wire [       NUM_PORTS-1:0] all_q_fill;
  wire [       NUM_PORTS-1:0] all_g_move;
  wire [       NUM_PORTS-1:0] all_q_move;
  wire [       NUM_PORTS-1:0] all_wrap;
  wire [ NUM_PORTS*GRP_W-1:0] all_group;
  wire [NUM_PORTS*SLOT_W-1:0] all_slot;

  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_step
      rp_sched_step #(
          .QUEUES_PER_PORT(QUEUES_PER_PORT),
          .CLASS_GROUPS   (CLASS_GROUPS),
          .GRP_W          (GRP_W),
          .SLOT_W         (SLOT_W)
      ) u_step (
          .q_elig     (q_elig[p*QUEUES_PER_PORT+:QUEUES_PER_PORT]),
          .q_hold     (q_hold[p*QUEUES_PER_PORT+:QUEUES_PER_PORT]),
          .q_flight   (q_stoppable[p*QUEUES_PER_PORT+:QUEUES_PER_PORT]),
          .q_pos      (q_pos[p*QUEUES_PER_PORT+:QUEUES_PER_PORT]),
          .g_pos      (g_pos[p*CLASS_GROUPS+:CLASS_GROUPS]),
          .g_ptr      (g_ptr[p*GRP_W+:GRP_W]),
          .q_ptr      (q_ptr[p*CLASS_GROUPS*SLOT_W+:CLASS_GROUPS*SLOT_W]),
          .step_nc    (all_nc[p]),
          .step_pick  (all_pick[p]),
          .step_g_fill(all_g_fill[p]),
          .step_q_fill(all_q_fill[p]),
          .step_g_move(all_g_move[p]),
          .step_q_move(all_q_move[p]),
          .step_wrap  (all_wrap[p]),
          .step_group (all_group[p*GRP_W+:GRP_W]),
          .step_slot  (all_slot[p*SLOT_W+:SLOT_W])
      );
    end
  endgenerate

  // Shadow apply state of each port as the next cycle will see it. The wrap
  // term of an apply is left out, because the granted port has no step in
  // stage 3 and that term is on a long path from the pick check.
  reg  [ NUM_PORTS-1:0] apply_pending_reg;
  wire [ NUM_PORTS-1:0] port_backlog;
  wire [ NUM_PORTS-1:0] apply_pending_seen = cfg_apply | (apply_pending_reg & port_backlog);

  // Granted step's queue and group, one-hot over all queues and groups
  wire [NUM_QUEUES-1:0] grant_q_hot;
  wire [NUM_GROUPS-1:0] grant_g_hot;

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_hot
      wire [ GRP_W-1:0] group = all_group[p*GRP_W+:GRP_W];
      wire [SLOT_W-1:0] slot = all_slot[p*SLOT_W+:SLOT_W];
      genvar k;
      for (k = 0; k < QUEUES_PER_PORT; k = k + 1) begin : g_queue
        localparam [31:0] K = k;
        wire match;
        if (CLASS_GROUPS > 1 && QUEUES_PER_GRP > 1) begin : g_both
          assign match = {group, slot} == K[QID_W-1:0];
        end else if (CLASS_GROUPS > 1) begin : g_group
          assign match = group[QID_W-1:0] == K[QID_W-1:0];
        end else begin : g_slot
          assign match = slot[QID_W-1:0] == K[QID_W-1:0];
        end
        assign grant_q_hot[p*QUEUES_PER_PORT+k] = grant[p] & match;
      end
      for (k = 0; k < CLASS_GROUPS; k = k + 1) begin : g_group
        localparam [31:0] K = k;
        assign grant_g_hot[p*CLASS_GROUPS+k] = grant[p] & (group == K[GRP_W-1:0]);
      end
    end
  endgenerate

  // ==========================================================================
  // Stage 2 registers
  // ==========================================================================
  // The flags and pointers of every port's step are registered beside the
  // one-hot selects, and stage 2 picks out the granted port's. The calendar
  // search then ends at the one-hot select registers.
  reg [       NUM_PORTS-1:0] s2_grant_reg;
  reg [      NUM_QUEUES-1:0] s2_q_hot_reg;
  reg [      NUM_GROUPS-1:0] s2_g_hot_reg;
  reg [       NUM_PORTS-1:0] s2_all_nc_reg;
  reg [       NUM_PORTS-1:0] s2_all_pick_reg;
  reg [       NUM_PORTS-1:0] s2_all_g_fill_reg;
  reg [       NUM_PORTS-1:0] s2_all_q_fill_reg;
  reg [       NUM_PORTS-1:0] s2_all_g_move_reg;
  reg [       NUM_PORTS-1:0] s2_all_q_move_reg;
  reg [       NUM_PORTS-1:0] s2_all_wrap_reg;
  reg [       NUM_PORTS-1:0] s2_all_shadow_reg;
  reg [ NUM_PORTS*GRP_W-1:0] s2_all_group_reg;
  reg [NUM_PORTS*SLOT_W-1:0] s2_all_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) s2_grant_reg <= {NUM_PORTS{1'b0}};
    else if (eval) s2_grant_reg <= grant;
  end

  always @(posedge clk) begin
    if (eval) begin
      s2_q_hot_reg      <= grant_q_hot;
      s2_g_hot_reg      <= grant_g_hot;
      s2_all_nc_reg     <= all_nc;
      s2_all_pick_reg   <= all_pick;
      s2_all_g_fill_reg <= all_g_fill;
      s2_all_q_fill_reg <= all_q_fill;
      s2_all_g_move_reg <= all_g_move;
      s2_all_q_move_reg <= all_q_move;
      s2_all_wrap_reg   <= all_wrap;
      s2_all_shadow_reg <= all_wrap & apply_pending_seen;
      s2_all_group_reg  <= all_group;
      s2_all_slot_reg   <= all_slot;
    end
  end

  // ==========================================================================
  // Stage 2: granted step
  // ==========================================================================
  wire s2_nc = |(s2_grant_reg & s2_all_nc_reg);
  wire s2_pick = |(s2_grant_reg & s2_all_pick_reg);
  wire s2_g_fill = |(s2_grant_reg & s2_all_g_fill_reg);
  wire s2_q_fill = |(s2_grant_reg & s2_all_q_fill_reg);
  wire s2_g_move = |(s2_grant_reg & s2_all_g_move_reg);
  wire s2_q_move = |(s2_grant_reg & s2_all_q_move_reg);
  wire s2_wrap = |(s2_grant_reg & s2_all_wrap_reg);

  reg [GRP_W-1:0] s2_group;
  reg [SLOT_W-1:0] s2_slot;
  integer r;

  always @* begin
    s2_group = {GRP_W{1'b0}};
    s2_slot  = {SLOT_W{1'b0}};
    for (r = 0; r < NUM_PORTS; r = r + 1) begin
      s2_group = s2_group | (s2_all_group_reg[r*GRP_W+:GRP_W] & {GRP_W{s2_grant_reg[r]}});
      s2_slot  = s2_slot | (s2_all_slot_reg[r*SLOT_W+:SLOT_W] & {SLOT_W{s2_grant_reg[r]}});
    end
  end

  // A step that wraps the group pointer opens a new round, so its fill
  // already takes the shadow quantum that its commit will copy. The fill and
  // shadow flags are folded into the quantum selects port by port, which keeps
  // a select across all ports out of the adder inputs.
  wire [NUM_QUEUES-1:0] s2_q_active;
  wire [NUM_QUEUES-1:0] s2_q_shadow;
  wire [NUM_GROUPS-1:0] s2_g_active;
  wire [NUM_GROUPS-1:0] s2_g_shadow;

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_fill_select
      wire [QUEUES_PER_PORT-1:0] queue_hot = s2_q_hot_reg[p*QUEUES_PER_PORT+:QUEUES_PER_PORT];
      wire [   CLASS_GROUPS-1:0] group_hot = s2_g_hot_reg[p*CLASS_GROUPS+:CLASS_GROUPS];
      wire                       shadow = s2_all_shadow_reg[p];
      wire                       q_fill = s2_all_q_fill_reg[p];
      wire                       g_fill = s2_all_g_fill_reg[p];
      wire [QUEUES_PER_PORT-1:0] q_active = {QUEUES_PER_PORT{q_fill & ~shadow}};
      wire [QUEUES_PER_PORT-1:0] q_shadow = {QUEUES_PER_PORT{q_fill & shadow}};
      wire [   CLASS_GROUPS-1:0] g_active = {CLASS_GROUPS{g_fill & ~shadow}};
      wire [   CLASS_GROUPS-1:0] g_shadow = {CLASS_GROUPS{g_fill & shadow}};

      assign s2_q_active[p*QUEUES_PER_PORT+:QUEUES_PER_PORT] = queue_hot & q_active;
      assign s2_q_shadow[p*QUEUES_PER_PORT+:QUEUES_PER_PORT] = queue_hot & q_shadow;
      assign s2_g_active[p*CLASS_GROUPS+:CLASS_GROUPS] = group_hot & g_active;
      assign s2_g_shadow[p*CLASS_GROUPS+:CLASS_GROUPS] = group_hot & g_shadow;
    end
  endgenerate

  // ==========================================================================
  // Stage 2: operands
  // ==========================================================================
  // Local queue index of the step
  wire [QID_W-1:0] step_local;

  generate
    if (CLASS_GROUPS > 1 && QUEUES_PER_GRP > 1) begin : g_local_both
      assign step_local = {s2_group[GRP_W-1:0], s2_slot[SLOT_W-1:0]};
    end else if (CLASS_GROUPS > 1) begin : g_local_group
      assign step_local = s2_group[QID_W-1:0];
    end else begin : g_local_slot
      assign step_local = s2_slot[QID_W-1:0];
    end
  endgenerate

  wire    [QID_W-1:0] local_queue = s2_nc ? NC_QUEUE[QID_W-1:0] : step_local;

  // Operands and quanta to add, selected by the one-hot queue and group
  reg     [DEF_W-1:0] sel_q_deficit;
  reg     [DEF_W-1:0] sel_g_deficit;
  reg     [QNT_W-1:0] q_add;
  reg     [QNT_W-1:0] g_add;
  reg     [LEN_W-1:0] sel_len;
  integer             o;

  always @* begin
    sel_q_deficit = {DEF_W{1'b0}};
    q_add         = {QNT_W{1'b0}};
    sel_len       = {LEN_W{1'b0}};
    for (o = 0; o < NUM_QUEUES; o = o + 1) begin
      sel_q_deficit = sel_q_deficit | (q_deficit[o*DEF_W+:DEF_W] & {DEF_W{s2_q_hot_reg[o]}});
      q_add         = q_add | (q_quantum[o*QNT_W+:QNT_W] & {QNT_W{s2_q_active[o]}}) |
                      (cfg_q_quantum[o*QNT_W+:QNT_W] & {QNT_W{s2_q_shadow[o]}});
      sel_len = sel_len | (q_head_len[o*LEN_W+:LEN_W] & {LEN_W{s2_q_hot_reg[o]}});
    end
  end

  always @* begin
    sel_g_deficit = {DEF_W{1'b0}};
    g_add         = {QNT_W{1'b0}};
    for (o = 0; o < NUM_GROUPS; o = o + 1) begin
      sel_g_deficit = sel_g_deficit | (g_deficit[o*DEF_W+:DEF_W] & {DEF_W{s2_g_hot_reg[o]}});
      g_add         = g_add | (g_quantum[o*QNT_W+:QNT_W] & {QNT_W{s2_g_active[o]}}) |
                      (cfg_g_quantum[o*QNT_W+:QNT_W] & {QNT_W{s2_g_shadow[o]}});
    end
  end

  // Queue and group numbers
  wire [GQ_W-1:0] sel_port_wide = {{(GQ_W - PORT_W) {1'b0}}, sel_port};
  wire [GQ_W-1:0] sel_queue = sel_port_wide * QPP_G + {{(GQ_W - QID_W) {1'b0}}, local_queue};
  wire [GQ_W-1:0] sel_group = sel_port_wide * CG_G + {{(GQ_W - GRP_W) {1'b0}}, s2_group};

  // ==========================================================================
  // Stage 2: fills
  // ==========================================================================
  // The deficits of a port are written in stage 3 and read here, but the
  // calendar never evaluates a port twice within 4 cycles, so the same port
  // is never in both stages and the values read need no bypass.
  wire [DEF_W-1:0] q_fill_sum = sel_q_deficit + {{(DEF_W - QNT_W) {1'b0}}, q_add};
  wire [DEF_W-1:0] g_fill_sum = sel_g_deficit + {{(DEF_W - QNT_W) {1'b0}}, g_add};

  // A fill that leaves the deficit at zero or below permits no pick
  wire q_fill_ok = ~s2_q_fill | (~q_fill_sum[DEF_W-1] & |q_fill_sum);
  wire g_fill_ok = ~s2_g_fill | (~g_fill_sum[DEF_W-1] & |g_fill_sum);
  wire drr_pick = s2_pick & q_fill_ok & g_fill_ok;

  // ==========================================================================
  // Stage 3 registers
  // ==========================================================================
  reg s3_valid_reg;
  reg [PORT_W-1:0] s3_port_reg;
  reg [GQ_W-1:0] s3_queue_reg;
  reg [GQ_W-1:0] s3_group_index_reg;
  reg [GRP_W-1:0] s3_group_reg;
  reg [SLOT_W-1:0] s3_slot_reg;
  reg s3_nc_reg;
  reg s3_pick_reg;
  reg s3_drr_pick_reg;
  reg s3_g_fill_ok_reg;
  reg s3_g_fill_reg;
  reg s3_q_fill_reg;
  reg s3_g_move_reg;
  reg s3_q_move_reg;
  reg s3_wrap_reg;
  reg [DEF_W-1:0] s3_q_fill_sum_reg;
  reg [DEF_W-1:0] s3_g_fill_sum_reg;
  reg [LEN_W-1:0] s3_len_reg;

  wire s3_valid_en = sel_valid | s3_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) s3_valid_reg <= 1'b0;
    else if (s3_valid_en) s3_valid_reg <= sel_valid;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_nc_reg        <= 1'b0;
      s3_pick_reg      <= 1'b0;
      s3_drr_pick_reg  <= 1'b0;
      s3_g_fill_ok_reg <= 1'b0;
      s3_g_fill_reg    <= 1'b0;
      s3_q_fill_reg    <= 1'b0;
      s3_g_move_reg    <= 1'b0;
      s3_q_move_reg    <= 1'b0;
      s3_wrap_reg      <= 1'b0;
    end else if (sel_valid) begin
      s3_nc_reg        <= s2_nc;
      s3_pick_reg      <= s2_pick;
      s3_drr_pick_reg  <= drr_pick;
      s3_g_fill_ok_reg <= g_fill_ok;
      s3_g_fill_reg    <= s2_g_fill;
      s3_q_fill_reg    <= s2_q_fill;
      s3_g_move_reg    <= s2_g_move;
      s3_q_move_reg    <= s2_q_move;
      s3_wrap_reg      <= s2_wrap;
    end
  end

  always @(posedge clk) begin
    if (sel_valid) begin
      s3_port_reg        <= sel_port;
      s3_queue_reg       <= sel_queue;
      s3_group_index_reg <= sel_group;
      s3_group_reg       <= s2_group;
      s3_slot_reg        <= s2_slot;
      s3_q_fill_sum_reg  <= q_fill_sum;
      s3_g_fill_sum_reg  <= g_fill_sum;
      s3_len_reg         <= sel_len;
    end
  end

  // ==========================================================================
  // Stage 3: qualify, pick and update
  // ==========================================================================
  // Pause, drop mode and credit can change after the step was chosen, so the
  // pick is checked against the status of its own cycle. A refused pick
  // commits nothing and the port is simply evaluated again.

  // The status vectors are padded to a power of two, so that every index
  // value selects a defined bit.
  reg [  (1<<GQ_W)-1:0] q_elig_padded;
  reg [(1<<PORT_W)-1:0] port_ready_padded;

  always @(*) begin
    q_elig_padded                    = {(1 << GQ_W) {1'b0}};
    q_elig_padded[NUM_QUEUES-1:0]    = q_elig;
    port_ready_padded                = {(1 << PORT_W) {1'b0}};
    port_ready_padded[NUM_PORTS-1:0] = port_ready;
  end

  wire s3_take = s3_nc_reg | s3_pick_reg;
  wire s3_ok = q_elig_padded[s3_queue_reg] & port_ready_padded[s3_port_reg];
  wire s3_commit = s3_valid_reg & (~s3_take | s3_ok);

  assign pick_valid = s3_valid_reg & s3_ok & (s3_nc_reg | s3_drr_pick_reg);
  assign pick_queue = s3_queue_reg;

  // A group fill that permits no pick leaves the queue level untouched
  wire [DEF_W-1:0] s3_len_ext = {{(DEF_W - LEN_W) {1'b0}}, s3_len_reg};
  wire [DEF_W-1:0] q_pick = s3_q_fill_sum_reg - s3_len_ext;
  wire [DEF_W-1:0] g_pick = s3_g_fill_sum_reg - s3_len_ext;
  wire [DEF_W-1:0] q_sum = s3_drr_pick_reg ? q_pick : s3_q_fill_sum_reg;
  wire [DEF_W-1:0] g_sum = s3_drr_pick_reg ? g_pick : s3_g_fill_sum_reg;
  wire q_step = s3_commit & s3_g_fill_ok_reg;
  wire q_write = q_step & (s3_pick_reg | s3_q_fill_reg);
  wire g_write = s3_commit & (s3_pick_reg | s3_g_fill_reg);
  wire [GQ_W-1:0] q_write_index = s3_queue_reg;
  wire [GQ_W-1:0] g_write_index = s3_group_index_reg;

  // ==========================================================================
  // Stage 4: status catch-up
  // ==========================================================================
  reg s4_valid_reg;
  reg [PORT_W-1:0] s4_port_reg;

  wire s4_valid_en = pick_valid | s4_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) s4_valid_reg <= 1'b0;
    else if (s4_valid_en) s4_valid_reg <= pick_valid;
  end

  always @(posedge clk) begin
    if (pick_valid) s4_port_reg <= s3_port_reg;
  end

  // ==========================================================================
  // Pick of the previous cycle
  // ==========================================================================
  // Port status shows the context a pick takes one cycle after queue status
  // and DRR state show the pick, so the eligibility summary needs this.
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_picked
      assign port_picked[p] = s4_valid_reg & (s4_port_reg == p);
    end
  endgenerate

  // ==========================================================================
  // Shadow quanta
  // ==========================================================================
  wire [NUM_PORTS-1:0] port_wrap;
  wire [NUM_PORTS-1:0] apply_now;

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_apply
      assign port_backlog[p] = |q_nonempty[p*QUEUES_PER_PORT+:QUEUES_PER_PORT];
      assign port_wrap[p]    = s3_commit & s3_g_move_reg & s3_wrap_reg & (s3_port_reg == p);
      assign apply_now[p]    = apply_pending_reg[p] & (~port_backlog[p] | port_wrap[p]);
    end
  endgenerate

  // Reset counts as an apply, so the reset shadow values are copied in the
  // first cycle after reset, while no queue is backlogged.
  wire [NUM_PORTS-1:0] apply_pending_next = cfg_apply | (apply_pending_reg & ~apply_now);
  wire                 apply_pending_en = |(cfg_apply | apply_now);

  always @(posedge clk) begin
    if (!rst_n) apply_pending_reg <= {NUM_PORTS{1'b1}};
    else if (apply_pending_en) apply_pending_reg <= apply_pending_next;
  end

  // ==========================================================================
  // Queue state
  // ==========================================================================
  generate
    for (q = 0; q < NUM_QUEUES; q = q + 1) begin : g_queue
      if ((q % QUEUES_PER_PORT) == NC_QUEUE) begin : g_nc
        assign q_deficit[q*DEF_W+:DEF_W] = {DEF_W{1'b0}};
        assign q_quantum[q*QNT_W+:QNT_W] = {QNT_W{1'b0}};
      end else begin : g_drr
        reg  [DEF_W-1:0] deficit_reg;
        reg  [QNT_W-1:0] quantum_reg;

        // A positive deficit is dropped when the queue empties, in any port.
        wire             hit = q_write & (q_write_index == q);
        wire             clear = q_pos[q] & ~q_nonempty[q];
        wire             deficit_en = hit | clear;
        wire [DEF_W-1:0] deficit_next = hit ? q_sum : {DEF_W{1'b0}};

        always @(posedge clk) begin
          if (!rst_n) deficit_reg <= {DEF_W{1'b0}};
          else if (deficit_en) deficit_reg <= deficit_next;
        end

        always @(posedge clk) begin
          if (apply_now[q/QUEUES_PER_PORT]) quantum_reg <= cfg_q_quantum[q*QNT_W+:QNT_W];
        end

        assign q_deficit[q*DEF_W+:DEF_W] = deficit_reg;
        assign q_quantum[q*QNT_W+:QNT_W] = quantum_reg;
      end
    end
  endgenerate

  // ==========================================================================
  // Group state
  // ==========================================================================
  generate
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin : g_group
      localparam FIRST = (g % CLASS_GROUPS) * QUEUES_PER_GRP;
      localparam LAST = FIRST + QUEUES_PER_GRP;
      localparam DRR_QUEUES = (LAST > NC_QUEUE) ? NC_QUEUE - FIRST : QUEUES_PER_GRP;
      localparam BASE = (g / CLASS_GROUPS) * QUEUES_PER_PORT + FIRST;

      reg  [ DEF_W-1:0] deficit_reg;
      reg  [ QNT_W-1:0] quantum_reg;
      reg  [SLOT_W-1:0] ptr_reg;

      wire              backlog = |q_nonempty[BASE+:DRR_QUEUES];
      wire              hit = g_write & (g_write_index == g);
      wire              clear = g_pos[g] & ~backlog;
      wire              deficit_en = hit | clear;
      wire [ DEF_W-1:0] deficit_next = hit ? g_sum : {DEF_W{1'b0}};

      always @(posedge clk) begin
        if (!rst_n) deficit_reg <= {DEF_W{1'b0}};
        else if (deficit_en) deficit_reg <= deficit_next;
      end

      always @(posedge clk) begin
        if (apply_now[g/CLASS_GROUPS]) quantum_reg <= cfg_g_quantum[g*QNT_W+:QNT_W];
      end

      wire ptr_en = q_step & s3_q_move_reg & (g_write_index == g);

      always @(posedge clk) begin
        if (!rst_n) ptr_reg <= {SLOT_W{1'b0}};
        else if (ptr_en) ptr_reg <= s3_slot_reg;
      end

      assign g_deficit[g*DEF_W+:DEF_W] = deficit_reg;
      assign g_quantum[g*QNT_W+:QNT_W] = quantum_reg;
      assign q_ptr[g*SLOT_W+:SLOT_W]   = ptr_reg;
    end
  endgenerate

  // ==========================================================================
  // Port state
  // ==========================================================================
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      reg  [GRP_W-1:0] ptr_reg;

      wire             ptr_en = s3_commit & s3_g_move_reg & (s3_port_reg == p);

      always @(posedge clk) begin
        if (!rst_n) ptr_reg <= {GRP_W{1'b0}};
        else if (ptr_en) ptr_reg <= s3_group_reg;
      end

      assign g_ptr[p*GRP_W+:GRP_W] = ptr_reg;

      // The group vectors are padded to a power of two, so that every
      // pointer value selects a defined entry.
      wire [GRP_W-1:0] cur_group = ptr_reg;
      reg [(1<<GRP_W)*SLOT_W-1:0] port_q_ptr;
      reg [(1<<GRP_W)-1:0] port_g_pos;

      always @* begin
        port_q_ptr                          = {((1 << GRP_W) * SLOT_W) {1'b0}};
        port_q_ptr[CLASS_GROUPS*SLOT_W-1:0] = q_ptr[p*CLASS_GROUPS*SLOT_W+:CLASS_GROUPS*SLOT_W];
        port_g_pos                          = {(1 << GRP_W) {1'b0}};
        port_g_pos[CLASS_GROUPS-1:0]        = g_pos[p*CLASS_GROUPS+:CLASS_GROUPS];
      end

      wire [QUEUES_PER_PORT-1:0] port_q_hold = q_hold[p*QUEUES_PER_PORT+:QUEUES_PER_PORT];
      wire [SLOT_W-1:0] cur_slot = port_q_ptr[cur_group*SLOT_W+:SLOT_W];
      wire [QID_W-1:0] cur_local;

      if (CLASS_GROUPS > 1 && QUEUES_PER_GRP > 1) begin : g_cur_both
        assign cur_local = {cur_group, cur_slot};
      end else if (CLASS_GROUPS > 1) begin : g_cur_group
        assign cur_local = cur_group[QID_W-1:0];
      end else begin : g_cur_slot
        assign cur_local = cur_slot[QID_W-1:0];
      end

      // The DRR of a port is stuck while its current group has a positive
      // deficit and that group's current queue is in flight with a positive
      // deficit. Such a port is left out of the calendar search.
      assign port_stuck[p] = port_g_pos[cur_group] & port_q_hold[cur_local];
    end
  endgenerate

endmodule
