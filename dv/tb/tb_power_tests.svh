// ============================================================================
// tb_power_tests.svh : power proxy and watchdog scan rate tests
// ============================================================================

// ============================================================================
// RAM enables and scheduler evaluations
// ============================================================================
// Sampled on the falling edge, after the macro models have counted the
// enables of the rising edge.
longint ram_enables_before;
longint last_enable_cycle;
longint last_eval_cycle;
longint last_deq_cycle;
longint eval_count;

task automatic power_monitor();
  forever begin
    @(negedge clk);
    if (rp_sim_stats::ram_enables != ram_enables_before) last_enable_cycle = cycle;
    ram_enables_before = rp_sim_stats::ram_enables;
    if (rst_n && stat_sched_eval) begin
      last_eval_cycle = cycle;
      eval_count++;
    end
    if (rst_n && m_deq_valid && m_deq_ready) last_deq_cycle = cycle;
  end
endtask

// Enables and evaluations over an idle window that starts 64 cycles after
// the last cell left
task automatic check_idle(string what, int window);
  longint enables0;
  longint evals0;
  longint start;
  start = last_deq_cycle;
  if (cycle < start + 64) wait_cycles(int'(start + 64 - cycle));
  enables0 = rp_sim_stats::ram_enables;
  evals0   = eval_count;
  wait_cycles(window);
  $display("%s: last cell at %0d, last RAM enable %0d and last evaluation %0d cycles after it",
           what, start, last_enable_cycle - start, last_eval_cycle - start);
  $display("%s: %0d RAM enables and %0d evaluations in %0d idle cycles", what,
           rp_sim_stats::ram_enables - enables0, eval_count - evals0, window);
  if (last_deq_cycle != start) tb_error($sformatf("%s: a cell left in the idle window", what));
  if (rp_sim_stats::ram_enables != enables0)
    tb_error($sformatf("%s: %0d RAM enables while idle", what, rp_sim_stats::ram_enables - enables0
             ));
  if (eval_count != evals0)
    tb_error($sformatf("%s: %0d scheduler evaluations while idle", what, eval_count - evals0));
  if (last_enable_cycle > start + 64)
    tb_error($sformatf(
             "%s: RAM enable %0d cycles after the last cell", what, last_enable_cycle - start));
  if (last_eval_cycle > start + 64)
    tb_error(
        $sformatf(
        "%s: scheduler evaluation %0d cycles after the last cell", what, last_eval_cycle - start));
endtask

// Random traffic, then a long idle window, twice. The second round has a small
// shared pool, so drops are counted while cells still leave, and holds a
// lossless pause through the idle window so that the watchdog scans fast.
task automatic test_pwr_idle();
  watchdog_limit = cycle + 3000000;
  for (int round = 0; round < 2; round++) begin
    if (round == 1) set_shared_size(400);
    set_mac_line_rates(4);
    for (int p = 0; p < NUM_PORTS; p++) begin
      gen_on[p]        = 1;
      gen_rate[p]      = line_rate(p) * 4;
      gen_len_mode[p]  = LEN_MIXED;
      gen_dest_mode[p] = DEST_RANDOM;
      gen_random_pq[p] = 1;
      gen_limit[p]     = gen_count[p] + 40;
    end
    wait_drained(2000000);
    if (round == 1) peer_pause(2, LOSSLESS_PRIO_A, -1);
    check_idle($sformatf("pwr_idle round %0d", round), 20000);
    if (round == 1) peer_pause_stop(2, LOSSLESS_PRIO_A);
  end
  $display("pwr_idle: %0d packets dropped", model.n_drops);
  if (model.n_drops == 0) tb_error("the small shared pool dropped nothing");
  set_shared_size(model.num_cells - NUM_PORTS * 8 * 8 - NUM_PORTS * 2 * 80);
  expect_idle_buffer("pwr_idle");
endtask

// ============================================================================
// SRAM accesses per cell
// ============================================================================
// Uniform load at a quarter of every port's line rate, counted from reset to
// the end of the drain, so every access made for a cell is included.
task automatic test_pwr_quarter_load(len_mode_e len_mode, longint window);
  longint enables0 = rp_sim_stats::ram_enables;
  longint cells0 = n_grant_hs - drop_beats;
  longint cells;
  real    per_cell;

  watchdog_limit = cycle + window + 2000000;
  set_mac_line_rates(1);
  for (int p = 0; p < NUM_PORTS; p++) begin
    gen_on[p]        = 1;
    gen_rate[p]      = line_rate(p) / 4;
    gen_len_mode[p]  = len_mode;
    gen_len[p]       = 64;
    gen_dest_mode[p] = DEST_RANDOM;
    gen_random_pq[p] = 1;
  end
  wait_cycles(window);
  stop_generators();
  wait_drained(1000000);
  cells    = n_grant_hs - drop_beats - cells0;
  per_cell = real'(rp_sim_stats::ram_enables - enables0) / real'((cells > 0) ? cells : 1);
  $display("pwr_quarter_load: %0d cells, %0d RAM enables, %.3f SRAM accesses per cell (limit 5)",
           cells, rp_sim_stats::ram_enables - enables0, per_cell);
  if (cells == 0) tb_error("no cell was granted");
  if (per_cell > 5.0) tb_error($sformatf("%.3f SRAM accesses per cell, above 5", per_cell));
endtask

// ============================================================================
// Watchdog scan rate
// ============================================================================
// The scan pointer moves once per 16 cycles unless a lossless pause is seen.
// A pause on a lossy priority must not speed it up.
task automatic count_scan_moves(string what, int window, output int moves, output int longest);
  int gap = 0;
  int previous = int'(dut.u_pfcwd.scan_global);
  moves   = 0;
  longest = 0;
  repeat (window) begin
    @(posedge clk);
    gap++;
    if (int'(dut.u_pfcwd.scan_global) != previous) begin
      moves++;
      if (gap > longest) longest = gap;
      gap = 0;
    end
    previous = int'(dut.u_pfcwd.scan_global);
  end
  $display("pwr_scan: %s: %0d moves in %0d cycles, longest gap %0d", what, moves, window, longest);
endtask

task automatic test_pwr_scan();
  int     window = 16 * NUM_QUEUES * 2;
  int     moves;
  int     longest;
  longint enables0;
  longint start;

  watchdog_limit = cycle + 400000;
  push_raw(64, 0, 0, 32'd1 << 1, 0);
  wait_drained(20000);
  enables0 = rp_sim_stats::ram_enables;

  count_scan_moves("idle", window, moves, longest);
  if (moves < window / 16 - 1 || moves > window / 16 + 1 || longest > 16)
    tb_error($sformatf("idle scan: %0d moves in %0d cycles, expected one per 16", moves, window));

  peer_pause(3, 0, -1);
  wait_cycles(8);
  count_scan_moves("lossy pause", window, moves, longest);
  if (moves > window / 16 + 1)
    tb_error($sformatf("lossy pause: %0d moves in %0d cycles, expected one per 16", moves, window));
  peer_pause_stop(3, 0);

  peer_pause(3, LOSSLESS_PRIO_A, -1);
  wait_cycles(8);
  count_scan_moves("lossless pause", window, moves, longest);
  if (moves < window - 1)
    tb_error($sformatf(
             "lossless pause: %0d moves in %0d cycles, expected one per cycle", moves, window));

  // Slow again once the sticky pause bits clear, within two fast scans
  peer_pause_stop(3, LOSSLESS_PRIO_A);
  wait_cycles(4 * NUM_QUEUES);
  count_scan_moves("after the pause", window, moves, longest);
  if (moves > window / 16 + 1)
    tb_error($sformatf(
             "after the pause: %0d moves in %0d cycles, expected one per 16", moves, window));

  $display("pwr_scan: %0d RAM enables while scanning", rp_sim_stats::ram_enables - enables0);
  if (rp_sim_stats::ram_enables != enables0) tb_error("the idle watchdog scan enabled a RAM");
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic power_tests(input string name, output bit found);
  found = 1;
  case (name)
    "pwr_idle", "pwr_quarter_load", "pwr_quarter_load_mixed", "pwr_scan": begin
      start_pfc_monitor();
      fork
        power_monitor();
      join_none
    end
    default: begin
      found = 0;
      return;
    end
  endcase
  case (name)
    "pwr_idle":               test_pwr_idle();
    "pwr_quarter_load":       test_pwr_quarter_load(LEN_FIXED, 100000);
    "pwr_quarter_load_mixed": test_pwr_quarter_load(LEN_MIXED, 100000);
    default:                  test_pwr_scan();
  endcase
endtask
