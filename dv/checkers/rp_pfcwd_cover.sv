// ============================================================================
// rp_pfcwd_cover.sv : watchdog cover points
// ============================================================================

`include "rp_tm_defs.vh"

module rp_pfcwd_cover #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic [           NUM_PORTS*`RP_NUM_PRIO-1:0] pause_rx,
    input logic                                         pick_valid,
    input logic [$clog2(NUM_PORTS*QUEUES_PER_PORT)-1:0] pick_queue,
    input logic [        NUM_PORTS*QUEUES_PER_PORT-1:0] q_nonempty,
    input logic [        NUM_PORTS*QUEUES_PER_PORT-1:0] q_dropmode,
    input logic [                     `RP_NUM_PRIO-1:0] cfg_lossless_mask,
    input logic [       QUEUES_PER_PORT*`RP_PRIO_W-1:0] cfg_prio_map,
    input logic                                         cfg_wd_enable,
    input logic [        NUM_PORTS*QUEUES_PER_PORT-1:0] evt_q_storm,
    input logic [        NUM_PORTS*QUEUES_PER_PORT-1:0] evt_q_restore,
    input logic                                         visit_valid,
    input logic [$clog2(NUM_PORTS*QUEUES_PER_PORT)-1:0] visit_queue,
    input logic                                         visit_watch
);

  // Shared width table, not every entry is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SERVICE_GAP = 16;
  localparam UNPAUSE_GAP = 4;

  // ==========================================================================
  // Pause and lossless state per queue
  // ==========================================================================
  logic [NUM_QUEUES-1:0] pause_q;
  logic [NUM_QUEUES-1:0] lossless_q;
  logic [    NUM_PG-1:0] lossless_pg;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      automatic int prio = int'(cfg_prio_map[(q%QUEUES_PER_PORT)*`RP_PRIO_W+:`RP_PRIO_W]);
      pause_q[q]    = pause_rx[(q/QUEUES_PER_PORT)*`RP_NUM_PRIO+prio];
      lossless_q[q] = cfg_lossless_mask[prio];
    end
    for (int g = 0; g < NUM_PG; g++) lossless_pg[g] = cfg_lossless_mask[g%`RP_NUM_PRIO];
  end

  // ==========================================================================
  // Service and pause history
  // ==========================================================================
  logic        [    NUM_PG-1:0] pause_before       [       1:2];
  logic        [NUM_QUEUES-1:0] pause_q_before;
  int unsigned                  since_pick         [NUM_QUEUES];
  int unsigned                  since_unpause      [NUM_QUEUES];
  logic        [NUM_QUEUES-1:0] served_then_paused;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pause_before[1]    <= '0;
      pause_before[2]    <= '0;
      pause_q_before     <= '0;
      served_then_paused <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        since_pick[q]    <= SERVICE_GAP;
        since_unpause[q] <= UNPAUSE_GAP;
      end
    end else begin
      pause_before[1] <= pause_rx;
      pause_before[2] <= pause_before[1];
      pause_q_before  <= pause_q;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (pick_valid && int'(pick_queue) == q) since_pick[q] <= 0;
        else if (since_pick[q] < SERVICE_GAP) since_pick[q] <= since_pick[q] + 1;
        if (!pause_q[q] && pause_q_before[q]) since_unpause[q] <= 0;
        else if (since_unpause[q] < UNPAUSE_GAP) since_unpause[q] <= since_unpause[q] + 1;
        if (pause_q[q] && !pause_q_before[q] && since_pick[q] < SERVICE_GAP && q_nonempty[q])
          served_then_paused[q] <= 1'b1;
        else if (evt_q_storm[q] || (pick_valid && int'(pick_queue) == q) || !pause_q[q])
          served_then_paused[q] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Storms and restores
  // ==========================================================================
  cp_storm :
  cover property (@(posedge clk) disable iff (!rst_n) evt_q_storm != '0)
    rp_cover_pkg::hit("cp_storm");

  cp_restore :
  cover property (@(posedge clk) disable iff (!rst_n) evt_q_restore != '0)
    rp_cover_pkg::hit("cp_restore");

  cp_storm_after_service :
  cover property (@(posedge clk) disable iff (!rst_n) (evt_q_storm & served_then_paused) != '0)
    rp_cover_pkg::hit("cp_storm_after_service");

  cp_pick_in_visit_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      visit_valid && visit_watch && pick_valid && pick_queue == visit_queue)
    rp_cover_pkg::hit("cp_pick_in_visit_write");

  cp_pause_single_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
      (pause_before[1] & ~pause_before[2] & ~pause_rx & lossless_pg) != '0)
    rp_cover_pkg::hit("cp_pause_single_cycle");

  cp_pause_ignored_dropmode :
  cover property (@(posedge clk) disable iff (!rst_n) (q_dropmode & pause_q) != '0)
    rp_cover_pkg::hit("cp_pause_ignored_dropmode");

  cp_pick_after_unpause :
  cover property (@(posedge clk) disable iff (!rst_n)
      pick_valid && lossless_q[pick_queue] && since_unpause[pick_queue] < UNPAUSE_GAP)
    rp_cover_pkg::hit("cp_pick_after_unpause");

  cp_stall_watchdog_off :
  cover property (@(posedge clk) disable iff (!rst_n)
      !cfg_wd_enable && (q_nonempty & pause_q & lossless_q & ~q_dropmode) != '0)
    rp_cover_pkg::hit("cp_stall_watchdog_off");

endmodule

bind rp_pfcwd rp_pfcwd_cover #(
    .NUM_PORTS      (NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT),
    .CLASS_GROUPS   (CLASS_GROUPS),
    .NUM_CELLS      (NUM_CELLS),
    .COPY_ENTRIES   (COPY_ENTRIES)
) u_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .pause_rx         (pause_rx),
    .pick_valid       (pick_valid),
    .pick_queue       (pick_queue),
    .q_nonempty       (q_nonempty),
    .q_dropmode       (q_dropmode),
    .cfg_lossless_mask(cfg_lossless_mask),
    .cfg_prio_map     (cfg_prio_map),
    .cfg_wd_enable    (cfg_wd_enable),
    .evt_q_storm      (evt_q_storm),
    .evt_q_restore    (evt_q_restore),
    .visit_valid      (visit_valid_reg),
    .visit_queue      (visit_queue_reg),
    .visit_watch      (visit_watch_reg)
);
