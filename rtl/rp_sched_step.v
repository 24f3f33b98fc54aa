// ============================================================================
// rp_sched_step.v : one HDRR step for the chosen port
// ============================================================================
module rp_sched_step #(
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter GRP_W           = 2,
    parameter SLOT_W          = 1
) (
    input  wire [    QUEUES_PER_PORT-1:0] q_elig,
    input  wire [    QUEUES_PER_PORT-1:0] q_hold,
    input  wire [    QUEUES_PER_PORT-1:0] q_flight,
    input  wire [    QUEUES_PER_PORT-1:0] q_pos,
    input  wire [       CLASS_GROUPS-1:0] g_pos,
    input  wire [              GRP_W-1:0] g_ptr,
    input  wire [CLASS_GROUPS*SLOT_W-1:0] q_ptr,
    output reg                            step_nc,
    output reg                            step_pick,
    output reg                            step_g_fill,
    output reg                            step_q_fill,
    output reg                            step_g_move,
    output reg                            step_q_move,
    output reg                            step_wrap,
    output reg  [              GRP_W-1:0] step_group,
    output reg  [             SLOT_W-1:0] step_slot
);

  localparam QUEUES_PER_GRP = QUEUES_PER_PORT / CLASS_GROUPS;
  localparam NC_QUEUE = QUEUES_PER_PORT - 1;

  // ==========================================================================
  // Queue level, every group in parallel
  // ==========================================================================
  wire [       CLASS_GROUPS-1:0] grp_cand;
  wire [       CLASS_GROUPS-1:0] grp_stay;
  wire [       CLASS_GROUPS-1:0] grp_hold;
  wire [       CLASS_GROUPS-1:0] grp_next_pos;
  wire [       CLASS_GROUPS-1:0] grp_next_elig;
  wire [CLASS_GROUPS*SLOT_W-1:0] grp_next;

  genvar g;
  generate
    for (g = 0; g < CLASS_GROUPS; g = g + 1) begin : g_group
      // The network-control queue takes no part in the DRR.
      wire [QUEUES_PER_GRP-1:0] drr_mask;
      genvar s;
      for (s = 0; s < QUEUES_PER_GRP; s = s + 1) begin : g_slot
        assign drr_mask[s] = (g * QUEUES_PER_GRP + s) != NC_QUEUE;
      end

      wire [QUEUES_PER_GRP-1:0] elig = q_elig[g*QUEUES_PER_GRP+:QUEUES_PER_GRP] & drr_mask;
      wire [QUEUES_PER_GRP-1:0] hold = q_hold[g*QUEUES_PER_GRP+:QUEUES_PER_GRP] & drr_mask;
      wire [QUEUES_PER_GRP-1:0] flight = q_flight[g*QUEUES_PER_GRP+:QUEUES_PER_GRP] & drr_mask;
      wire [QUEUES_PER_GRP-1:0] pos = q_pos[g*QUEUES_PER_GRP+:QUEUES_PER_GRP];

      // An in-flight queue stays backlogged, so the pointer may land on it and
      // fill it. Leaving it out would refill the other queues of the group, or
      // end the group's turn, on every step until its head advance. The hold
      // term is redundant but kept, as the unit synthesizes faster with it.
      wire [QUEUES_PER_GRP-1:0] cand = elig | hold | flight;
      wire [        SLOT_W-1:0] ptr = q_ptr[g*SLOT_W+:SLOT_W];
      wire [        SLOT_W-1:0] next;

      /* verilator lint_off PINCONNECTEMPTY */
      // The queue level needs no wrap flag
      rp_sched_rr #(
          .WIDTH  (QUEUES_PER_GRP),
          .INDEX_W(SLOT_W)
      ) u_queue_rr (
          .mask (cand),
          .last (ptr),
          .found(grp_cand[g]),
          .wrap (),
          .index(next)
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign grp_stay[g]                = elig[ptr] & pos[ptr];
      assign grp_hold[g]                = hold[ptr];
      assign grp_next_pos[g]            = pos[next];
      assign grp_next_elig[g]           = elig[next];
      assign grp_next[g*SLOT_W+:SLOT_W] = next;
    end
  endgenerate

  // ==========================================================================
  // Group level
  // ==========================================================================
  wire [GRP_W-1:0] g_next;
  wire             g_found;
  wire             g_next_wrap;

  rp_sched_rr #(
      .WIDTH  (CLASS_GROUPS),
      .INDEX_W(GRP_W)
  ) u_group_rr (
      .mask (grp_cand),
      .last (g_ptr),
      .found(g_found),
      .wrap (g_next_wrap),
      .index(g_next)
  );

  // The group vectors are padded to a power of two, so that every pointer
  // value selects a defined entry.
  localparam GRP_SLOTS = 1 << GRP_W;

  reg [       GRP_SLOTS-1:0] g_pos_padded;
  reg [       GRP_SLOTS-1:0] grp_cand_padded;
  reg [       GRP_SLOTS-1:0] grp_stay_padded;
  reg [       GRP_SLOTS-1:0] grp_hold_padded;
  reg [       GRP_SLOTS-1:0] grp_next_pos_padded;
  reg [       GRP_SLOTS-1:0] grp_next_elig_padded;
  reg [GRP_SLOTS*SLOT_W-1:0] q_ptr_padded;
  reg [GRP_SLOTS*SLOT_W-1:0] grp_next_padded;

  always @* begin
    g_pos_padded                             = {GRP_SLOTS{1'b0}};
    g_pos_padded[CLASS_GROUPS-1:0]           = g_pos;
    grp_cand_padded                          = {GRP_SLOTS{1'b0}};
    grp_cand_padded[CLASS_GROUPS-1:0]        = grp_cand;
    grp_stay_padded                          = {GRP_SLOTS{1'b0}};
    grp_stay_padded[CLASS_GROUPS-1:0]        = grp_stay;
    grp_hold_padded                          = {GRP_SLOTS{1'b0}};
    grp_hold_padded[CLASS_GROUPS-1:0]        = grp_hold;
    grp_next_pos_padded                      = {GRP_SLOTS{1'b0}};
    grp_next_pos_padded[CLASS_GROUPS-1:0]    = grp_next_pos;
    grp_next_elig_padded                     = {GRP_SLOTS{1'b0}};
    grp_next_elig_padded[CLASS_GROUPS-1:0]   = grp_next_elig;
    q_ptr_padded                             = {(GRP_SLOTS * SLOT_W) {1'b0}};
    q_ptr_padded[CLASS_GROUPS*SLOT_W-1:0]    = q_ptr;
    grp_next_padded                          = {(GRP_SLOTS * SLOT_W) {1'b0}};
    grp_next_padded[CLASS_GROUPS*SLOT_W-1:0] = grp_next;
  end

  wire              g_stay = g_pos_padded[g_ptr] & grp_cand_padded[g_ptr];
  wire [ GRP_W-1:0] g_sel = g_stay ? g_ptr : g_next;
  wire [SLOT_W-1:0] sel_ptr = q_ptr_padded[g_sel*SLOT_W+:SLOT_W];
  wire [SLOT_W-1:0] sel_next = grp_next_padded[g_sel*SLOT_W+:SLOT_W];

  // ==========================================================================
  // Step decision
  // ==========================================================================
  // A queue or group in flight with a positive deficit keeps the pointer, so a
  // step that lands on one moves the pointer there and picks nothing.
  // A fill and a pick share one step. The pick is dropped in the next stage if
  // the quantum does not bring the deficit above zero, to keep one pick per
  // cycle through every round boundary.
  // A network-control queue in flight and not paused or in drop mode blocks
  // the DRR step, so its next packet follows at the head advance.
  wire              nc_wait = q_flight[NC_QUEUE];

  always @* begin
    step_nc     = q_elig[NC_QUEUE];
    step_pick   = 1'b0;
    step_g_fill = 1'b0;
    step_q_fill = 1'b0;
    step_g_move = 1'b0;
    step_q_move = 1'b0;
    step_wrap   = 1'b0;
    step_group  = g_sel;
    step_slot   = sel_ptr;

    if (!step_nc && !nc_wait && g_found) begin
      step_g_move = !g_stay;
      step_wrap   = !g_stay & g_next_wrap;
      step_g_fill = !g_stay & !g_pos_padded[g_next];
      if (grp_stay_padded[g_sel]) begin
        step_pick = 1'b1;
      end else if (!grp_hold_padded[g_sel]) begin
        step_q_move = 1'b1;
        step_slot   = sel_next;
        step_pick   = grp_next_elig_padded[g_sel];
        step_q_fill = !grp_next_pos_padded[g_sel];
      end
    end
  end

endmodule
