// ============================================================================
// rp_sched_cover.sv : scheduler cover points
// ============================================================================

`include "rp_tm_defs.vh"

module rp_sched_cover #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic [        NUM_PORTS*QUEUES_PER_PORT-1:0] q_head_valid,
    input logic [        NUM_PORTS*QUEUES_PER_PORT-1:0] q_nonempty,
    input logic [        NUM_PORTS*QUEUES_PER_PORT-1:0] q_inflight,
    input logic [        NUM_PORTS*QUEUES_PER_PORT-1:0] q_paused,
    input logic [        NUM_PORTS*QUEUES_PER_PORT-1:0] q_dropmode,
    input logic [                        NUM_PORTS-1:0] port_ctx_one,
    input logic [                        NUM_PORTS-1:0] port_ctx_two,
    input logic                                         pick_valid,
    input logic [$clog2(NUM_PORTS*QUEUES_PER_PORT)-1:0] pick_queue,
    input logic [  `RP_CAL_SLOTS*$clog2(NUM_PORTS)-1:0] cfg_cal_port,
    input logic [                          `RP_CAL_W:0] cfg_cal_len,
    input logic                                         cfg_cal_load,
    input logic [                        NUM_PORTS-1:0] cfg_apply,
    input logic [                        NUM_PORTS-1:0] claim_held
);

  // Shared width table, not every entry is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HISTORY = 4;
  localparam SHORT_PAUSE = 256;

  // ==========================================================================
  // Status per queue and port
  // ==========================================================================
  logic [NUM_QUEUES-1:0] eligible;
  logic [NUM_PORTS-1:0] backlogged;
  logic [NUM_PORTS-1:0] any_eligible;
  logic [NUM_PORTS-1:0] drr_backlogged;
  logic [NUM_PORTS-1:0] adjacent;
  logic [PORT_W-1:0] pick_port;
  logic [QID_W-1:0] pick_index;

  assign eligible   = q_head_valid & ~q_paused & ~q_inflight & ~q_dropmode;
  assign pick_port  = PORT_W'(pick_queue / QUEUES_PER_PORT);
  assign pick_index = QID_W'(pick_queue % QUEUES_PER_PORT);

  always_comb begin
    backlogged     = '0;
    any_eligible   = '0;
    drr_backlogged = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      backlogged[q/QUEUES_PER_PORT] |= q_nonempty[q];
      any_eligible[q/QUEUES_PER_PORT] |= eligible[q];
      if (q % QUEUES_PER_PORT != NC_QUEUE) drr_backlogged[q/QUEUES_PER_PORT] |= q_nonempty[q];
    end
  end

  // Ports with two neighbouring slots in the calendar, the wrap included
  always_comb begin
    int length;
    adjacent = '0;
    length   = (cfg_cal_len == '0) ? 1 : int'(cfg_cal_len);
    for (int s = 0; s < `RP_CAL_SLOTS; s++) begin
      int next;
      next = (s + 1 == length) ? 0 : s + 1;
      if (s < length && length > 1 &&
          cfg_cal_port[s*PORT_W+:PORT_W] == cfg_cal_port[next*PORT_W+:PORT_W])
        adjacent[cfg_cal_port[s*PORT_W+:PORT_W]] = 1'b1;
    end
  end

  // ==========================================================================
  // Pick history
  // ==========================================================================
  logic            picked_before[1:HISTORY];
  logic [GQ_W-1:0] queue_before [1:HISTORY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 1; i <= HISTORY; i++) picked_before[i] <= 1'b0;
    end else begin
      picked_before[1] <= pick_valid;
      queue_before[1]  <= pick_queue;
      for (int i = 2; i <= HISTORY; i++) begin
        picked_before[i] <= picked_before[i-1];
        queue_before[i]  <= queue_before[i-1];
      end
    end
  end

  cp_pick_same_queue_4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      pick_valid && picked_before[HISTORY] && queue_before[HISTORY] == pick_queue)
    rp_cover_pkg::hit("cp_pick_same_queue_4");

  cp_pick_one_context :
  cover property (@(posedge clk) disable iff (!rst_n)
      pick_valid && port_ctx_one[pick_port] && !port_ctx_two[pick_port])
    rp_cover_pkg::hit("cp_pick_one_context");

  cp_calendar_adjacent_picks :
  cover property (@(posedge clk) disable iff (!rst_n)
      pick_valid && picked_before[HISTORY] && adjacent[pick_port] &&
      queue_before[HISTORY] / QUEUES_PER_PORT == pick_queue / QUEUES_PER_PORT)
    rp_cover_pkg::hit("cp_calendar_adjacent_picks");

  cp_nc_preempt :
  cover property (@(posedge clk) disable iff (!rst_n)
      pick_valid && int'(pick_index) == NC_QUEUE && drr_backlogged[pick_port])
    rp_cover_pkg::hit("cp_nc_preempt");

  // ==========================================================================
  // Configuration under traffic
  // ==========================================================================
  cp_quantum_apply_backlogged :
  cover property (@(posedge clk) disable iff (!rst_n) (cfg_apply & backlogged) != '0)
    rp_cover_pkg::hit("cp_quantum_apply_backlogged");

  cp_quantum_apply_idle :
  cover property (@(posedge clk) disable iff (!rst_n) (cfg_apply & ~backlogged) != '0)
    rp_cover_pkg::hit("cp_quantum_apply_idle");

  cp_quantum_apply_none_eligible :
  cover property (@(posedge clk) disable iff (!rst_n)
      (cfg_apply & backlogged & ~any_eligible) != '0)
    rp_cover_pkg::hit("cp_quantum_apply_none_eligible");

  cp_calendar_load_backlogged :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_cal_load && &backlogged)
    rp_cover_pkg::hit("cp_calendar_load_backlogged");

  cp_calendar_load_claims :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_cal_load && claim_held != '0)
    rp_cover_pkg::hit("cp_calendar_load_claims");

  // ==========================================================================
  // Status changes between a step and its pick
  // ==========================================================================
  logic [NUM_QUEUES-1:0] eligible_before [1:2];
  logic [NUM_QUEUES-1:0] paused_before;
  logic [NUM_QUEUES-1:0] dropmode_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eligible_before[1] <= '0;
      eligible_before[2] <= '0;
      paused_before      <= '0;
      dropmode_before    <= '0;
    end else begin
      eligible_before[1] <= eligible;
      eligible_before[2] <= eligible_before[1];
      paused_before      <= q_paused;
      dropmode_before    <= q_dropmode;
    end
  end

  cp_pause_after_step :
  cover property (@(posedge clk) disable iff (!rst_n)
      (q_paused & ~paused_before & eligible_before[2]) != '0)
    rp_cover_pkg::hit("cp_pause_after_step");

  cp_dropmode_after_step :
  cover property (@(posedge clk) disable iff (!rst_n)
      (q_dropmode & ~dropmode_before & eligible_before[2]) != '0)
    rp_cover_pkg::hit("cp_dropmode_after_step");

  // ==========================================================================
  // Turns cut by pause and turns kept in flight
  // ==========================================================================
  // A queue paused while it is the last DRR pick of its port and still
  // backlogged is paused in mid-turn until its next pick.
  logic        [     QID_W-1:0] last_drr     [ NUM_PORTS];
  logic        [ NUM_PORTS-1:0] last_valid;
  logic        [NUM_QUEUES-1:0] mid_turn;
  logic        [NUM_QUEUES-1:0] short_pause;
  int unsigned                  paused_for   [NUM_QUEUES];
  logic        [ NUM_PORTS-1:0] kept_waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid   <= '0;
      mid_turn     <= '0;
      short_pause  <= '0;
      kept_waiting <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) paused_for[q] <= 0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        automatic int port = q / QUEUES_PER_PORT;
        automatic int index = q % QUEUES_PER_PORT;
        paused_for[q] <= q_paused[q] ? paused_for[q] + 1 : 0;
        if (q_paused[q] && !paused_before[q] && q_nonempty[q] && last_valid[port] &&
            int'(last_drr[port]) == index) begin
          mid_turn[q]    <= 1'b1;
          short_pause[q] <= 1'b0;
        end else if (!q_nonempty[q] || (pick_valid && int'(pick_queue) == q)) begin
          mid_turn[q]    <= 1'b0;
          short_pause[q] <= 1'b0;
        end else if (mid_turn[q] && !q_paused[q] && paused_before[q] &&
                     paused_for[q] < SHORT_PAUSE) begin
          short_pause[q] <= 1'b1;
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        automatic int   queue = p * QUEUES_PER_PORT + int'(last_drr[p]);
        automatic logic rival = 1'b0;
        for (int i = 0; i < QUEUES_PER_PORT; i++)
        if (i != NC_QUEUE && i != int'(last_drr[p])) rival |= eligible[p*QUEUES_PER_PORT+i];
        if (pick_valid && int'(pick_port) == p && int'(pick_index) != NC_QUEUE) begin
          last_valid[p]   <= 1'b1;
          last_drr[p]     <= pick_index;
          kept_waiting[p] <= 1'b0;
        end else if (last_valid[p] && q_inflight[queue] && rival) begin
          kept_waiting[p] <= 1'b1;
        end
      end
    end
  end

  cp_pause_mid_round :
  cover property (@(posedge clk) disable iff (!rst_n) pick_valid && mid_turn[pick_queue])
    rp_cover_pkg::hit("cp_pause_mid_round");

  cp_short_pause_resume :
  cover property (@(posedge clk) disable iff (!rst_n) pick_valid && short_pause[pick_queue])
    rp_cover_pkg::hit("cp_short_pause_resume");

  cp_inflight_keeps_pointer :
  cover property (@(posedge clk) disable iff (!rst_n)
      pick_valid && int'(pick_index) != NC_QUEUE && kept_waiting[pick_port] &&
      pick_index == last_drr[pick_port])
    rp_cover_pkg::hit("cp_inflight_keeps_pointer");

endmodule

bind rp_sched rp_sched_cover #(
    .NUM_PORTS      (NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT),
    .CLASS_GROUPS   (CLASS_GROUPS),
    .NUM_CELLS      (NUM_CELLS),
    .COPY_ENTRIES   (COPY_ENTRIES)
) u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .q_head_valid(q_head_valid),
    .q_nonempty  (q_nonempty),
    .q_inflight  (q_inflight),
    .q_paused    (q_paused),
    .q_dropmode  (q_dropmode),
    .port_ctx_one(port_ctx_one),
    .port_ctx_two(port_ctx_two),
    .pick_valid  (pick_valid),
    .pick_queue  (pick_queue),
    .cfg_cal_port(cfg_cal_port),
    .cfg_cal_len (cfg_cal_len),
    .cfg_cal_load(cfg_cal_load),
    .cfg_apply   (cfg_apply),
    .claim_held  (u_cal.claim_held)
);
