// ============================================================================
// rp_pfcwd_chk.sv : watchdog scan and drop-mode assertions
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
    input logic [        NUM_PORTS*QUEUES_PER_PORT-1:0] q_flush_pending,
    input logic [        NUM_PORTS*QUEUES_PER_PORT-1:0] q_paused,
    input logic [        NUM_PORTS*QUEUES_PER_PORT-1:0] q_dropmode,
    input logic [           NUM_PORTS*`RP_NUM_PRIO-1:0] xoff_block,
    input logic [                     `RP_NUM_PRIO-1:0] cfg_lossless_mask,
    input logic [       QUEUES_PER_PORT*`RP_PRIO_W-1:0] cfg_prio_map,
    input logic                                         cfg_wd_enable,
    input logic [        NUM_PORTS*QUEUES_PER_PORT-1:0] evt_q_storm,
    input logic [        NUM_PORTS*QUEUES_PER_PORT-1:0] evt_q_restore,
    input logic                                         fast_scan,
    input logic [$clog2(NUM_PORTS*QUEUES_PER_PORT)-1:0] scan_global
);

  // Shared width table, not every entry is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOW_GAP = 16;

  // ==========================================================================
  // Drop mode
  // ==========================================================================
  logic [NUM_PG-1:0] block_needed;

  always_comb begin
    block_needed = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (q_dropmode[q])
        block_needed[(q / QUEUES_PER_PORT) * `RP_NUM_PRIO +
                     cfg_prio_map[(q % QUEUES_PER_PORT) * `RP_PRIO_W +: `RP_PRIO_W]] = 1'b1;
    end
  end

  a_block_dropmode :
  assert property (@(posedge clk) disable iff (!rst_n) (block_needed & ~xoff_block) == '0)
  else $error("rp_pfcwd: drop-mode queue without xoff_block on its port and priority");

  a_dropmode_unpaused :
  assert property (@(posedge clk) disable iff (!rst_n) (q_paused & q_dropmode) == '0)
  else $error("rp_pfcwd: drop-mode queue reported paused");

  a_dropmode_rise :
  assert property (@(posedge clk) disable iff (!rst_n) (q_dropmode & ~$past(
      q_dropmode
  )) == evt_q_storm)
  else $error("rp_pfcwd: drop mode entered without a storm event, or the reverse");

  a_dropmode_fall :
  assert property (@(posedge clk) disable iff (!rst_n) (~q_dropmode & $past(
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

  a_no_storm_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(cfg_wd_enable) |-> evt_q_storm == '0)
  else $error("rp_pfcwd: storm declared with the watchdog disabled");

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

endmodule

bind rp_pfcwd rp_pfcwd_chk #(
    .NUM_PORTS      (NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT),
    .CLASS_GROUPS   (CLASS_GROUPS),
    .NUM_CELLS      (NUM_CELLS),
    .COPY_ENTRIES   (COPY_ENTRIES)
) u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .pause_rx         (pause_rx),
    .q_flush_pending  (q_flush_pending),
    .q_paused         (q_paused),
    .q_dropmode       (q_dropmode),
    .xoff_block       (xoff_block),
    .cfg_lossless_mask(cfg_lossless_mask),
    .cfg_prio_map     (cfg_prio_map),
    .cfg_wd_enable    (cfg_wd_enable),
    .evt_q_storm      (evt_q_storm),
    .evt_q_restore    (evt_q_restore),
    .fast_scan        (fast_scan),
    .scan_global      (scan_global)
);
