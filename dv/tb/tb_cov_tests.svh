// ============================================================================
// tb_cov_tests.svh : credit overflow, busy flush and held restore tests
// ============================================================================

localparam bit [15:0] COV_CREDIT_OVERFLOW = 16'h004C;

logic [NUM_PORTS-1:0] cov_credit_pulse;

// ============================================================================
// Credit overflow
// ============================================================================
// The extra pulse is forced onto the whole credit vector while every MAC is
// idle, so no real credit return is lost under the force.
task automatic test_cov_credit_overflow();
  string name = "cov_credit_overflow";
  int    port = 3;

  wait_cycles(20);
  cov_credit_pulse = NUM_PORTS'(1) << port;
  @(negedge clk);
  force credit_return = cov_credit_pulse;
  @(negedge clk);
  release credit_return;
  wait_cycles(8);
  u_apb.expect_read(COV_CREDIT_OVERFLOW, 1 << port);

  // Clear, then a second overflow on another port
  u_apb.write(COV_CREDIT_OVERFLOW, 1 << port);
  u_apb.expect_read(COV_CREDIT_OVERFLOW, 0);
  cov_credit_pulse = NUM_PORTS'(1);
  @(negedge clk);
  force credit_return = cov_credit_pulse;
  @(negedge clk);
  release credit_return;
  wait_cycles(8);
  u_apb.expect_read(COV_CREDIT_OVERFLOW, 1);
  u_apb.write(COV_CREDIT_OVERFLOW, 1);

  // The discarded credits must not count. A slow MAC on the port would
  // overrun its FIFO on a seventeenth credit.
  set_mac_line_rates(1);
  mac_rate[port] = line_rate(port) / 8;
  for (int i = 0; i < 48; i++) push_raw(256, i % 2, 0, 32'd1 << port, 0);
  wait_drained(400000);
  u_apb.expect_read(COV_CREDIT_OVERFLOW, 0);
  expect_idle_buffer(name);
endtask

// ============================================================================
// Flush of a stormed queue while the holders keep sending copies
// ============================================================================
// Unlike mc_flush_shared, the holder MACs drain at once, so copies of other
// multicast packets leave them in most cycles while the walker frees the
// flushed copies, and the two copy reads meet.
task automatic test_cov_mc_flush_busy();
  string        name = "cov_mc_flush_busy";
  int           flushed_port = 2;
  int           queue_index = mc_queue_of(3);
  int           gq = flushed_port * QUEUES_PER_PORT + queue_index;
  int           pause_bit = flushed_port * 8 + 3;
  bit    [31:0] holders = (32'd1 << 5) | (32'd1 << 9) | (32'd1 << 11) | (32'd1 << 13);
  bit           feeding;
  logic  [31:0] value;

  watchdog_limit = cycle + 3000000;
  start_pfc_monitor();
  set_mac_unlimited();

  // Copies parked on the paused port
  pause_rx[pause_bit] <= 1'b1;
  wait_cycles(4);
  for (int i = 0; i < 60; i++)
    mc_push(rand_range(64, 1200), 10 + i % 6, 3, holders | (32'd1 << flushed_port), queue_index);
  mc_wait_stored(100000);

  // Holder traffic
  feeding = 1;
  fork
    begin
      for (int i = 0; i < 400 && feeding; i++)
      mc_push(rand_range(64, 600), 10 + i % 6, 3, holders, queue_index);
    end
  join_none

  // Storm, flush and restore
  wait_cycles(200);
  u_apb.write(MC_WD_TIMEBASE, 16);
  u_apb.write(MC_WD_RESTORE, 16);
  u_apb.write(MC_WD_DETECT, 4);
  mc_poll(MC_Q_STORMS + 16'(gq * 4), 1, 50000, value);
  if (value != 1) tb_error($sformatf("%s: Q_STORMS %0d, expected 1", name, value));
  wait_cycles(2000);
  pause_rx[pause_bit] <= 1'b0;
  mc_poll(MC_Q_RESTORES + 16'(gq * 4), 1, 50000, value);
  if (value != 1) tb_error($sformatf("%s: Q_RESTORES %0d, expected 1", name, value));

  wait_cycles(RESTORE_SETTLE + 500);
  feeding = 0;
  mc_wait_stored(400000);
  wait_drained(400000);
  expect_idle_buffer(name);

  u_apb.write(MC_WD_DETECT, 100);
  u_apb.write(MC_WD_RESTORE, 200);
  u_apb.write(MC_WD_TIMEBASE, 384);
endtask

// ============================================================================
// Restore due while the flush still runs
// ============================================================================
// A lossless pause on another, empty port keeps the watchdog scan fast, and
// the restore time is one tick, so the first visit after the pause ends
// finds the restore due while the walker still frees the long backlog.
task automatic test_cov_restore_hold();
  string name = "cov_restore_hold";
  int    port = 6;
  int    other = 9;
  int    queue = queue_of_prio(LOSSLESS_PRIO_B, 0);
  int    gq = port * QUEUES_PER_PORT + queue;
  int    storms;
  int    restores;

  watchdog_limit = cycle + 3000000;
  start_pfc_monitor();
  set_watchdog(25, 1, 1);
  set_mac_line_rates(2);
  for (int s = 0; s < 2; s++) begin
    gen_on[s]        = 1;
    gen_rate[s]      = -1;
    gen_len_mode[s]  = LEN_MIXED;
    gen_len_max[s]   = 9216;
    gen_prio[s]      = LOSSLESS_PRIO_B;
    gen_dest_mode[s] = DEST_FIXED;
    gen_dest[s]      = port;
    gen_queue[s]     = queue;
  end
  peer_pause(other, LOSSLESS_PRIO_B, -1);
  wait_cycles(3000);

  for (int round = 0; round < 3; round++) begin
    storms   = storm_events[gq];
    restores = restore_events[gq];
    peer_pause(port, LOSSLESS_PRIO_B, -1);
    wait_storm(gq, storms, 20000);
    if (storm_events[gq] == storms) tb_error($sformatf("%s round %0d: no storm", name, round));
    peer_pause_stop(port, LOSSLESS_PRIO_B);
    wait_restore(gq, restores, 200000);
    if (restore_events[gq] == restores)
      tb_error($sformatf("%s round %0d: no restore", name, round));
    wait_cycles(3000);
  end

  stop_generators();
  peer_pause_stop(other, LOSSLESS_PRIO_B);
  wait_drained(1000000);
  expect_storm_counts(gq);
  expect_idle_buffer(name);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic cov_tests(input string name, output bit found);
  found = 1;
  case (name)
    "cov_credit_overflow": test_cov_credit_overflow();
    "cov_mc_flush_busy":   test_cov_mc_flush_busy();
    "cov_restore_hold":    test_cov_restore_hold();
    default:               found = 0;
  endcase
endtask
