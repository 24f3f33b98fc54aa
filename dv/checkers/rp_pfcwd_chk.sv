// ============================================================================
// rp_pfcwd_chk.sv : watchdog scan, storm timing and drop-mode assertions
// ============================================================================
`include "rp_tm_defs.vh"

module rp_pfcwd_chk #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic [           NUM_PORTS*`RP_NUM_PRIO-1:0] pause_rx,
    input logic [           NUM_PORTS*`RP_NUM_PRIO-1:0] xoff_tx,
    input logic                                         pick_valid,
    input logic [$clog2(NUM_PORTS*QUEUES_PER_PORT)-1:0] pick_queue,
    input logic [        NUM_PORTS*QUEUES_PER_PORT-1:0] q_nonempty,
    input logic [        NUM_PORTS*QUEUES_PER_PORT-1:0] q_flush_pending,
    input logic [        NUM_PORTS*QUEUES_PER_PORT-1:0] q_paused,
    input logic [        NUM_PORTS*QUEUES_PER_PORT-1:0] q_dropmode,
    input logic [           NUM_PORTS*`RP_NUM_PRIO-1:0] xoff_block,
    input logic [                     `RP_NUM_PRIO-1:0] cfg_lossless_mask,
    input logic [       QUEUES_PER_PORT*`RP_PRIO_W-1:0] cfg_prio_map,
    input logic                                         cfg_wd_enable,
    input logic [                    `RP_WD_TIME_W-1:0] cfg_wd_detect,
    input logic [                    `RP_WD_TIME_W-1:0] cfg_wd_restore,
    input logic [                    `RP_WD_BASE_W-1:0] cfg_wd_timebase,
    input logic [        NUM_PORTS*QUEUES_PER_PORT-1:0] evt_q_storm,
    input logic [        NUM_PORTS*QUEUES_PER_PORT-1:0] evt_q_restore,
    input logic                                         fast_scan,
    input logic                                         visit,
    input logic [$clog2(NUM_PORTS*QUEUES_PER_PORT)-1:0] scan_global,
    input logic                                         visit_valid_reg,
    input logic [$clog2(NUM_PORTS*QUEUES_PER_PORT)-1:0] visit_queue_reg,
    input logic [        NUM_PORTS*QUEUES_PER_PORT-1:0] stamp_valid,
    input logic [           NUM_PORTS*`RP_NUM_PRIO-1:0] sticky_reg
);

  // Shared width table, not every entry is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOW_GAP = 16;
  localparam SETTINGS_W = 1 + 2 * `RP_WD_TIME_W + `RP_WD_BASE_W + `RP_NUM_PRIO +
      QUEUES_PER_PORT * `RP_PRIO_W;
  localparam [GQ_W:0] QUEUE_COUNT = (GQ_W + 1)'(NUM_QUEUES);

  // ==========================================================================
  // Drop mode
  // ==========================================================================
  logic [NUM_PG-1:0] block_needed;

  always_comb begin
    block_needed = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (q_dropmode[q])
        block_needed[(q / QUEUES_PER_PORT) * `RP_NUM_PRIO +
                     int'(cfg_prio_map[(q % QUEUES_PER_PORT) * `RP_PRIO_W +: `RP_PRIO_W])] = 1'b1;
    end
  end

  a_block_dropmode :
  assert property (@(posedge clk) disable iff (!rst_n) (block_needed & ~xoff_block) == '0)
  else $error("rp_pfcwd: drop-mode queue without xoff_block on its port and priority");

  a_xoff_dropmode :
  assert property (@(posedge clk) disable iff (!rst_n) (block_needed & xoff_tx) == '0)
  else $error("rp_pfcwd: XOFF sent for a port and priority with a drop-mode queue");

  a_pick_dropmode :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && {1'b0, pick_queue} < QUEUE_COUNT |-> !q_dropmode[pick_queue])
  else $error("rp_pfcwd: drop-mode queue %0d picked", pick_queue);

  a_dropmode_unpaused :
  assert property (@(posedge clk) disable iff (!rst_n) (q_paused & q_dropmode) == '0)
  else $error("rp_pfcwd: drop-mode queue reported paused");

  // A reset of one cycle leaves $past with the drop modes from before it
  logic previous_reset_n;

  always_ff @(posedge clk) previous_reset_n <= rst_n;

  a_dropmode_rise :
  assert property (@(posedge clk) disable iff (!rst_n) previous_reset_n |-> (q_dropmode & ~$past(
      q_dropmode
  )) == evt_q_storm)
  else $error("rp_pfcwd: drop mode entered without a storm event, or the reverse");

  a_dropmode_fall :
  assert property (@(posedge clk) disable iff (!rst_n) previous_reset_n |-> (~q_dropmode & $past(
      q_dropmode
  )) == evt_q_restore)
  else $error("rp_pfcwd: drop mode left without a restore event, or the reverse");

  a_event_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({evt_q_storm, evt_q_restore}))
  else $error("rp_pfcwd: more than one storm or restore event in a cycle");

  a_restore_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) (evt_q_restore & $past(
      q_flush_pending
  )) == '0)
  else $error("rp_pfcwd: restore while the flush is pending");

  // ==========================================================================
  // Visit pipeline
  // ==========================================================================
  a_visit_write :
  assert property (@(posedge clk) disable iff (!rst_n) visit_valid_reg |-> $past(
      visit
  ) && visit_queue_reg == $past(
      scan_global
  ))
  else $error("rp_pfcwd: visit written without its read, or to another queue");

  a_visit_read :
  assert property (@(posedge clk) disable iff (!rst_n) visit |=> visit_valid_reg)
  else $error("rp_pfcwd: visit read without its write");

  // A pick meets the visit of its queue in the read or the write cycle, and
  // the write must not bring back the stamp that the pick dropped.
  a_pick_drops_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && {1'b0, pick_queue} < QUEUE_COUNT && !q_dropmode[pick_queue] |=>
      !stamp_valid[$past(
      pick_queue
  )])
  else $error("rp_pfcwd: stamp of queue %0d kept over a pick", $past(pick_queue));

  a_disable_drops_stamps :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_wd_enable |=> (stamp_valid & ~$past(
      q_dropmode
  )) == '0)
  else $error("rp_pfcwd: stamp kept with the watchdog disabled");

  a_no_storm_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(cfg_wd_enable) |-> evt_q_storm == '0)
  else $error("rp_pfcwd: storm declared with the watchdog disabled");

  // ==========================================================================
  // Storm and restore timing
  // ==========================================================================
  // Each queue counts the cycles it has been paused, backlogged, unpicked and
  // watched, the cycles it has been backlogged and unpicked, and the cycles
  // since its pause was last high. A queue empties only by a pick or a
  // flush, so a storm needs the detection time of backlog without a pick.
  // Any change of the watchdog settings starts the counts again. The times
  // are 64-bit, since a tick count times a time base can pass 2 ** 32.
  longint                  tick_cycles;
  longint                  detect_cycles;
  longint                  detect_earliest;
  longint                  restore_earliest;
  longint                  since_setting;
  logic   [SETTINGS_W-1:0] settings;
  logic   [SETTINGS_W-1:0] settings_reg;
  logic                    changed;

  assign tick_cycles = (cfg_wd_timebase <= 1) ? 64'd1 : longint'(cfg_wd_timebase);
  // The latest storm is checked exactly at D * T + 2 * P cycles after the
  // pause, the end of the interface's window.
  assign detect_cycles = longint'(cfg_wd_detect) * tick_cycles + 2 * NUM_QUEUES;
  assign detect_earliest = (cfg_wd_detect == 0) ? 64'd0 :
      (longint'(cfg_wd_detect) - 1) * tick_cycles + 1;
  assign restore_earliest = (cfg_wd_restore == 0) ? 64'd0 :
      (longint'(cfg_wd_restore) - 1) * tick_cycles + 1;
  assign settings = {
    cfg_wd_enable, cfg_wd_detect, cfg_wd_restore, cfg_wd_timebase, cfg_lossless_mask, cfg_prio_map
  };
  assign changed = settings != settings_reg;

  always_ff @(posedge clk) settings_reg <= settings;

  always_ff @(posedge clk)
    if (!rst_n || changed) since_setting <= 0;
    else since_setting <= since_setting + 1;

  genvar q;
  generate
    for (q = 0; q < NUM_QUEUES; q = q + 1) begin : g_queue
      localparam PORT = q / QUEUES_PER_PORT;
      localparam INDEX = q % QUEUES_PER_PORT;

      logic   [`RP_PRIO_W-1:0] prio;
      logic                    lossless;
      logic                    paused;
      logic                    picked;
      logic                    stalled;
      longint                  stalled_cycles;
      longint                  since_idle;
      longint                  since_pause;

      assign prio = cfg_prio_map[INDEX*`RP_PRIO_W+:`RP_PRIO_W];
      assign lossless = cfg_lossless_mask[prio];
      assign paused = pause_rx[PORT*`RP_NUM_PRIO+int'(prio)];
      assign picked = pick_valid && pick_queue == GQ_W'(q);
      assign stalled = cfg_wd_enable && lossless && paused && q_nonempty[q] && !q_dropmode[q] &&
          !picked;

      always_ff @(posedge clk)
        if (!rst_n || changed) begin
          stalled_cycles <= 0;
          since_idle     <= 0;
          since_pause    <= 0;
        end else begin
          stalled_cycles <= stalled ? stalled_cycles + 1 : 0;
          since_idle     <= (picked || !q_nonempty[q]) ? 0 : since_idle + 1;
          since_pause    <= paused ? 0 : since_pause + 1;
        end

      a_storm_late :
      assert property (@(posedge clk) disable iff (!rst_n) stalled_cycles <= detect_cycles)
      else $error("rp_pfcwd: queue %0d stalled %0d cycles without a storm", q, stalled_cycles);

      a_storm_early :
      assert property (@(posedge clk) disable iff (!rst_n)
          evt_q_storm[q] && since_setting > since_idle |-> since_idle >= detect_earliest)
      else $error("rp_pfcwd: queue %0d stormed %0d cycles after a pick or empty", q, since_idle);

      // The visit reads the queue two cycles before its storm event
      logic watched_before;
      logic watched_read;
      always_ff @(posedge clk) begin
        watched_before <= lossless && q_nonempty[q];
        watched_read   <= watched_before;
      end

      a_storm_watched :
      assert property (@(posedge clk) disable iff (!rst_n) evt_q_storm[q] |-> watched_read)
      else $error("rp_pfcwd: storm of queue %0d that was not lossless and backlogged", q);

      a_restore_early :
      assert property (@(posedge clk) disable iff (!rst_n)
          evt_q_restore[q] && since_setting > since_pause |-> since_pause >= restore_earliest)
      else $error("rp_pfcwd: queue %0d restored %0d cycles after a pause", q, since_pause);
    end
  endgenerate

  // ==========================================================================
  // Scan rate
  // ==========================================================================
  // stay_count is the number of cycles since the pointer last moved; the slow
  // rate is checked from the first move after reset.
  logic [GQ_W-1:0] previous_scan;
  logic [     4:0] stay_count;
  logic            moved;
  logic            seen_move;

  assign moved = (scan_global != previous_scan);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_scan <= '0;
      stay_count    <= '0;
      seen_move     <= 1'b0;
    end else begin
      previous_scan <= scan_global;
      stay_count    <= moved ? '0 : stay_count + 1'b1;
      if (moved) seen_move <= 1'b1;
    end
  end

  a_scan_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      moved |-> scan_global == ((previous_scan == GQ_W'(NUM_QUEUES - 1)) ?
          '0 : previous_scan + 1'b1))
  else $error("rp_pfcwd: scan pointer skipped a queue");

  a_scan_fast :
  assert property (@(posedge clk) disable iff (!rst_n) fast_scan |=> moved)
  else $error("rp_pfcwd: fast scan did not advance");

  a_scan_slow :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen_move && !moved |-> stay_count < SLOW_GAP - 1)
  else $error("rp_pfcwd: slow scan slower than one queue per %0d cycles", SLOW_GAP);

  a_scan_slow_exact :
  assert property (@(posedge clk) disable iff (!rst_n) seen_move && moved && !$past(
      fast_scan
  ) |-> stay_count == SLOW_GAP - 1)
  else $error("rp_pfcwd: slow scan faster than one queue per %0d cycles", SLOW_GAP);

  a_fast_on_pause :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pause_rx & {NUM_PORTS{cfg_lossless_mask}}) != '0 ##1 $stable(
      cfg_lossless_mask
  ) |-> fast_scan)
  else $error("rp_pfcwd: lossless pause did not start the fast scan");

  // ==========================================================================
  // Sticky pause
  // ==========================================================================
  logic              previous_visit;
  logic [NUM_PG-1:0] previous_pause;
  logic [NUM_PG-1:0] previous_sticky;

  always_ff @(posedge clk) begin
    previous_visit  <= visit;
    previous_pause  <= pause_rx & {NUM_PORTS{cfg_lossless_mask}};
    previous_sticky <= sticky_reg;
  end

  a_sticky_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      previous_reset_n |-> (previous_pause & ~sticky_reg) == '0)
  else $error("rp_pfcwd: lossless pause did not set its sticky bit");

  a_sticky_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      previous_reset_n && (previous_sticky & ~sticky_reg) != '0 |-> previous_visit)
  else $error("rp_pfcwd: sticky bit cleared outside a visit");

endmodule

// Bound at the top level, where the XOFF output and the picks can be seen
bind rp_tm rp_pfcwd_chk #(
    .NUM_PORTS      (NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT),
    .CLASS_GROUPS   (CLASS_GROUPS),
    .NUM_CELLS      (NUM_CELLS),
    .COPY_ENTRIES   (COPY_ENTRIES)
) u_pfcwd_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .pause_rx         (pause_rx),
    .xoff_tx          (xoff_tx),
    .pick_valid       (pick_valid),
    .pick_queue       (pick_queue),
    .q_nonempty       (q_nonempty),
    .q_flush_pending  (q_flush_pending),
    .q_paused         (q_paused),
    .q_dropmode       (q_dropmode),
    .xoff_block       (xoff_block),
    .cfg_lossless_mask(cfg_lossless_mask),
    .cfg_prio_map     (cfg_prio_map),
    .cfg_wd_enable    (cfg_wd_enable),
    .cfg_wd_detect    (cfg_wd_detect),
    .cfg_wd_restore   (cfg_wd_restore),
    .cfg_wd_timebase  (cfg_wd_timebase),
    .evt_q_storm      (evt_q_storm),
    .evt_q_restore    (evt_q_restore),
    .fast_scan        (u_pfcwd.fast_scan),
    .visit            (u_pfcwd.visit),
    .scan_global      (u_pfcwd.scan_global),
    .visit_valid_reg  (u_pfcwd.visit_valid_reg),
    .visit_queue_reg  (u_pfcwd.visit_queue_reg),
    .stamp_valid      (u_pfcwd.stamp_valid),
    .sticky_reg       (u_pfcwd.sticky_reg)
);
