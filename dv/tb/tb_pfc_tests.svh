// ============================================================================
// tb_pfc_tests.svh : PFC, headroom and pause-storm watchdog tests
// ============================================================================

// ============================================================================
// Registers
// ============================================================================
localparam bit [15:0] REG_WD_CTRL = 16'h0018;
localparam bit [15:0] REG_WD_DETECT = 16'h001C;
localparam bit [15:0] REG_WD_RESTORE = 16'h0020;
localparam bit [15:0] REG_WD_TIMEBASE = 16'h0024;
localparam bit [15:0] REG_QUEUE_DROPS = 16'h2000;
localparam bit [15:0] REG_Q_STORMS = 16'h2800;
localparam bit [15:0] REG_Q_RESTORES = 16'h2C00;

localparam int LOSSLESS_PRIO_A = 3;
localparam int LOSSLESS_PRIO_B = 4;

// ============================================================================
// Received pause and drop-mode monitor
// ============================================================================
// The link peers in the ingress model send the PFC frames. Once a test has
// posted a pause, pause_rx follows their decoded level.
bit pfc_monitor_on;
bit dropmode_seen[NUM_QUEUES];
longint storm_cycle[NUM_QUEUES];
longint restore_cycle[NUM_QUEUES];
int storm_events[NUM_QUEUES];
int restore_events[NUM_QUEUES];
longint pause_rise[NUM_PORTS*8];
longint pause_fall[NUM_PORTS*8];
logic [NUM_PORTS*8-1:0] pause_before;
logic [NUM_PORTS*8-1:0] xoff_before;
longint xoff_rises;
longint xoff_since[NUM_PORTS*8];
int after_xoff[NUM_PORTS*8];
int after_xoff_peak;
bit pause_from_peers;
int storms_with_xoff;

task automatic peer_pause(int port, int prio, longint cycles);
  pause_from_peers = 1;
  u_ingress.pause_start(port, prio, cycles);
endtask

task automatic peer_pause_stop(int port, int prio);
  pause_from_peers = 1;
  u_ingress.pause_stop(port, prio);
endtask

task automatic peer_pause_train(int port, int prio, int on_cycles, int off_cycles, int count);
  pause_from_peers = 1;
  u_ingress.pause_train(port, prio, on_cycles, off_cycles, count);
endtask

// The model follows the storms and restores that the block declares, and the
// tests check their timing against the watchdog rules.
task automatic pfc_monitor();
  forever begin
    @(posedge clk);
    if (pause_from_peers) pause_rx <= u_ingress.pause_level;
    if (!rst_n) begin
      foreach (dropmode_seen[q]) begin
        dropmode_seen[q]  = 0;
        storm_events[q]   = 0;
        restore_events[q] = 0;
      end
      pause_before = '0;
      xoff_before  = '0;
      continue;
    end

    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (dut.q_dropmode[q] && !dropmode_seen[q]) begin
        dropmode_seen[q] = 1;
        storm_cycle[q]   = cycle;
        storm_events[q]++;
        if (xoff_before[(q/QUEUES_PER_PORT)*8+model.cfg_prio_map[q%QUEUES_PER_PORT]])
          storms_with_xoff++;
        model.enter_dropmode(q, cycle);
      end else if (!dut.q_dropmode[q] && dropmode_seen[q]) begin
        dropmode_seen[q] = 0;
        restore_cycle[q] = cycle;
        restore_events[q]++;
        model.leave_dropmode(q, cycle);
      end
    end
    model.settle_flush(cycle);

    for (int i = 0; i < NUM_PORTS * 8; i++) begin
      if (pause_rx[i] && !pause_before[i]) pause_rise[i] = cycle;
      if (!pause_rx[i] && pause_before[i]) pause_fall[i] = cycle;
      if (xoff_tx[i] && !xoff_before[i]) begin
        xoff_rises++;
        xoff_since[i] = cycle;
      end
      if (!xoff_tx[i]) after_xoff[i] = 0;
    end
    pause_before = pause_rx;
    xoff_before  = xoff_tx;

    // Cells a group sent while its XOFF had been high for a few cycles. They
    // cannot go to the shared pool, so they land in headroom.
    if (s_enq_valid && s_enq_ready && s_enq_port < NUM_PORTS) begin
      automatic int group = int'(s_enq_port) * 8 + int'(s_enq_prio);
      if (xoff_tx[group] && cycle - xoff_since[group] >= 4) begin
        after_xoff[group] += (int'(s_enq_length) + 255) / 256;
        if (after_xoff[group] > after_xoff_peak) after_xoff_peak = after_xoff[group];
      end
    end
  end
endtask

task automatic start_pfc_monitor();
  if (pfc_monitor_on) return;
  pfc_monitor_on = 1;
  fork
    pfc_monitor();
  join_none
endtask

// ============================================================================
// Helpers
// ============================================================================
task automatic set_watchdog(int detect, int restore, int timebase);
  u_apb.write(REG_WD_TIMEBASE, timebase);
  u_apb.write(REG_WD_DETECT, detect);
  u_apb.write(REG_WD_RESTORE, restore);
endtask

task automatic set_profile(int profile, int min_cells, int headroom, int xoff_level, int xon_level);
  u_apb.write(REG_PROFILE + 16'(profile * 16), min_cells);
  u_apb.write(REG_PROFILE + 16'(profile * 16 + 4), headroom);
  u_apb.write(REG_PROFILE + 16'(profile * 16 + 8), xoff_level);
  u_apb.write(REG_PROFILE + 16'(profile * 16 + 12), xon_level);
  model.cfg_prof_min[profile]  = min_cells;
  model.cfg_prof_hdrm[profile] = headroom;
  model.cfg_prof_xoff[profile] = xoff_level;
  model.cfg_prof_xon[profile]  = xon_level;
endtask

task automatic set_group_profile(int port, int prio, int profile);
  logic [31:0] value;
  u_apb.read(REG_PG_PROFILE + 16'(port * 4), value);
  value[2*prio+:2] = 2'(profile);
  u_apb.write(REG_PG_PROFILE + 16'(port * 4), value);
  model.cfg_pg_prof[port*8+prio] = profile;
endtask

// Every raw request has had its grant beats
task automatic wait_requests_done(longint max_cycles);
  longint start = cycle;
  while ((raw_q.size() != 0 || s_enq_valid || model.pend.size() != 0 || model.granting != null) &&
         cycle - start < max_cycles)
    @(posedge clk);
  if (cycle - start >= max_cycles) tb_error("raw requests were not answered");
  wait_cycles(4);
endtask

task automatic wait_storm(int gq, int events_before, longint max_cycles);
  longint start = cycle;
  while (storm_events[gq] == events_before && cycle - start < max_cycles) @(posedge clk);
endtask

task automatic wait_restore(int gq, int events_before, longint max_cycles);
  longint start = cycle;
  while (restore_events[gq] == events_before && cycle - start < max_cycles) @(posedge clk);
endtask

// Storm event window after a continuous pause from cycle t, in the watchdog
// rules of the interface: t + (D - 1) * T + 1 to t + D * T + 2 * P
function automatic bit storm_in_window(string what, longint latency, int detect, int timebase);
  longint lo = longint'(detect - 1) * timebase + 1;
  longint hi = longint'(detect) * timebase + 2 * NUM_QUEUES;
  $display("%s: storm %0d cycles after the pause, window %0d to %0d", what, latency, lo, hi);
  if (latency < lo || latency > hi) begin
    tb_error($sformatf(
             "%s: storm %0d cycles after the pause, outside %0d to %0d", what, latency, lo, hi));
    return 0;
  end
  return 1;
endfunction

// A restore comes at least (R - 1) * T + 1 cycles after the pause ends. The
// latest is bounded by the sticky bit clearing (one fast scan and one port),
// the first slow visit that finds no pause, R ticks and the next slow visit.
function automatic void check_restore(string what, longint latency, int restore, int timebase);
  longint lo = longint'(restore - 1) * timebase + 1;
  longint hi = longint'(restore + 1) * timebase + 2 * 16 * NUM_QUEUES + NUM_QUEUES +
      QUEUES_PER_PORT;
  $display("%s: restore %0d cycles after the pause ended, window %0d to %0d", what, latency, lo,
           hi);
  if (latency < lo || latency > hi)
    tb_error(
        $sformatf(
        "%s: restore %0d cycles after the pause ended, outside %0d to %0d", what, latency, lo, hi));
endfunction

task automatic expect_storm_counts(int gq);
  u_apb.expect_read(REG_Q_STORMS + 16'(gq * 4), storm_events[gq]);
  u_apb.expect_read(REG_Q_RESTORES + 16'(gq * 4), restore_events[gq]);
endtask

// ============================================================================
// Full load with PFC
// ============================================================================
// 64-byte line rate on every port. Half the ports send a lossless priority,
// and the link peers of their partners pause it in long bursts. XOFF reaches the senders
// after 400 cycles, so the frames in flight land in headroom.
task automatic test_pfc_line_rate(longint window);
  longint        c0;
  longint        b0                 [MAX_PORTS];
  int            lossless_ports = 0;
  int            misses = 0;
  int            prio_of            [MAX_PORTS];
  logic   [31:0] value;

  watchdog_limit = cycle + window + 600000;
  set_mac_line_rates(1);
  xoff_delay = 400;
  for (int p = 0; p < NUM_PORTS; p++) begin
    case (p % 4)
      0:       prio_of[p] = LOSSLESS_PRIO_A;
      1:       prio_of[p] = LOSSLESS_PRIO_B;
      2:       prio_of[p] = 0;
      default: prio_of[p] = 1;
    endcase
    gen_on[p]        = 1;
    gen_rate[p]      = line_rate(p);
    gen_len[p]       = 64;
    gen_prio[p]      = prio_of[p];
    gen_queue[p]     = prio_of[p];
    gen_dest_mode[p] = DEST_FIXED;
    gen_dest[p]      = (p % 2 == 0) ? p + 1 : p - 1;
    if (p >= 16) gen_dest[p] = p;
  end

  // Pause bursts of 9,000 to 13,000 cycles, well inside the detection time
  for (int p = 0; p < NUM_PORTS; p++) begin
    int src = (p >= 16) ? p : ((p % 2 == 0) ? p + 1 : p - 1);
    if (prio_of[src] == LOSSLESS_PRIO_A || prio_of[src] == LOSSLESS_PRIO_B) begin
      peer_pause_train(p, prio_of[src], 9000 + 1000 * (p % 5), 7000 + 700 * (p % 3), 1000);
      lossless_ports++;
    end
  end

  wait_cycles(5000);
  c0 = cycle;
  for (int p = 0; p < NUM_PORTS; p++) b0[p] = mac_wire_bytes[p];
  wait_cycles(window);
  for (int p = 0; p < NUM_PORTS; p++) begin
    int  src = (p >= 16) ? p : ((p % 2 == 0) ? p + 1 : p - 1);
    bit  lossless = (prio_of[src] == LOSSLESS_PRIO_A || prio_of[src] == LOSSLESS_PRIO_B);
    real expected = real'(line_rate(p)) / RATE_ONE * real'(cycle - c0);
    real ratio = real'(mac_wire_bytes[p] - b0[p]) / expected;
    $display("pfc_line_rate: port %0d at %.4f of line rate%s", p, ratio,
             lossless ? " (lossless, paused in bursts)" : "");
    if (!lossless && ratio < 0.995) misses++;
  end
  $display("pfc_line_rate: %0d paused ports, %0d XOFF assertions, %0d cells at most sent after one",
           lossless_ports, xoff_rises, after_xoff_peak);
  if (misses != 0) tb_error($sformatf("%0d unpaused ports below 99.5%% of line rate", misses));
  if (xoff_rises == 0) tb_error("no XOFF was asserted");
  if (after_xoff_peak == 0) tb_error("no frame landed in headroom");
  if (model.n_lossless_drops != 0)
    tb_error($sformatf("model counted %0d lossless drops", model.n_lossless_drops));
  u_apb.read(REG_LOSSLESS_DROPS, value);
  $display("pfc_line_rate: LOSSLESS_DROPS %0d", value);
  if (value != 0) tb_error($sformatf("LOSSLESS_DROPS %0d with PFC active", value));
  foreach (storm_events[q])
    if (storm_events[q] != 0) tb_error($sformatf("queue %0d stormed under short pauses", q));

  stop_generators();
  for (int p = 0; p < NUM_PORTS; p++) for (int i = 0; i < 8; i++) peer_pause_stop(p, i);
  wait_drained(400000);
  expect_idle_buffer("pfc_line_rate");
endtask

// ============================================================================
// Headroom filled exactly
// ============================================================================
// Profile 2 has no minimum, an XOFF level of one jumbo frame and a headroom of
// two. The egress queue is paused, so nothing is released.
task automatic headroom_step(string what, int len, bit expect_drop);
  longint drops_before = drop_beats;
  push_raw(len, 2, LOSSLESS_PRIO_A, 32'd1 << 5, LOSSLESS_PRIO_A);
  wait_requests_done(20000);
  $display("pfc_headroom: %s, %0d bytes, %s", what, len,
           (drop_beats != drops_before) ? "dropped" : "admitted");
  if ((drop_beats != drops_before) != expect_drop)
    tb_error($sformatf(
             "%s: %0d bytes %s, expected %s",
             what,
             len,
             (drop_beats != drops_before) ? "dropped" : "admitted",
             expect_drop ? "a lossless drop" : "admitted"
             ));
endtask

task automatic test_pfc_headroom();
  int          src = 2;
  int          egress = 5;
  int          bit_index = src * 8 + LOSSLESS_PRIO_A;
  int          jumbo_cells = (9216 + 255) / 256;
  logic [31:0] value;

  watchdog_limit = cycle + 400000;
  set_mac_line_rates(1);
  set_profile(2, 0, 2 * jumbo_cells, jumbo_cells, 0);
  set_group_profile(src, LOSSLESS_PRIO_A, 2);
  peer_pause(egress, LOSSLESS_PRIO_A, -1);
  wait_cycles(20);

  // Exactly full on the last cell of the second headroom jumbo
  headroom_step("jumbo into the shared pool", 9216, 0);
  wait_cycles(10);
  u_apb.read(REG_SHARED_USED, value);
  $display("pfc_headroom: SHARED_USED %0d, XOFF %0b", value, xoff_tx[bit_index]);
  if (value != jumbo_cells) tb_error($sformatf("SHARED_USED %0d after one jumbo", value));
  if (!xoff_tx[bit_index]) tb_error("XOFF not asserted at the XOFF level");
  headroom_step("first jumbo into headroom", 9216, 0);
  headroom_step("second jumbo fills headroom on its last cell", 9216, 0);
  headroom_step("one cell over a full headroom", 64, 1);
  if (!xoff_tx[bit_index]) tb_error("XOFF dropped with headroom in use");

  peer_pause_stop(egress, LOSSLESS_PRIO_A);
  wait_drained(200000);
  if (xoff_tx[bit_index]) tb_error("XOFF still asserted after the drain");
  expect_idle_buffer("pfc_headroom");

  // A jumbo one cell over the limit, then a 35-cell frame that fits exactly
  peer_pause(egress, LOSSLESS_PRIO_A, -1);
  wait_cycles(20);
  headroom_step("jumbo into the shared pool", 9216, 0);
  headroom_step("one cell into headroom", 200, 0);
  headroom_step("jumbo into headroom", 9216, 0);
  headroom_step("jumbo one cell over the limit", 9216, 1);
  headroom_step("35 cells fill headroom on the last cell", 35 * 256, 0);
  headroom_step("one byte over a full headroom", 1, 1);

  peer_pause_stop(egress, LOSSLESS_PRIO_A);
  wait_drained(200000);
  expect_idle_buffer("pfc_headroom");
  u_apb.read(REG_LOSSLESS_DROPS, value);
  $display("pfc_headroom: LOSSLESS_DROPS %0d, model %0d", value, model.n_lossless_drops);
  if (value != 3) tb_error($sformatf("LOSSLESS_DROPS %0d, expected 3", value));
  if (model.n_lossless_drops != 3)
    tb_error($sformatf("model counted %0d lossless drops, expected 3", model.n_lossless_drops));
endtask

// ============================================================================
// Storm detection and restore
// ============================================================================
// The k-th queue of a port with the given priority
function automatic int queue_of_prio(int prio, int k);
  int found = 0;
  for (int q = 0; q < QUEUES_PER_PORT; q++) begin
    if (model.cfg_prio_map[q] != prio) continue;
    if (found == k) return q;
    found++;
  end
  return queue_of_prio(prio, 0);
endfunction

// The egress MAC is stalled, so the queue holds packets that cannot be picked
// for want of credits.
task automatic stall_backlog(int port, int queue, int src);
  int prio = model.cfg_prio_map[queue];
  mac_rate[port] = 0;
  for (int i = 0; i < 20; i++) push_raw(512, src, prio, 32'd1 << port, queue);
  wait_requests_done(20000);
  wait_cycles(300);
endtask

// The pause starts at a chosen scan phase and never ends until the storm has
// been checked.
task automatic storm_trial(string what, int port, int queue, int phase, int detect, int restore,
                           int timebase);
  int            gq = port * QUEUES_PER_PORT + queue;
  int            prio = model.cfg_prio_map[queue];
  int            bit_index = port * 8 + prio;
  int            src = (port + 1) % NUM_PORTS;
  int            storms = storm_events[gq];
  int            restores = restore_events[gq];
  longint        drops_before;
  longint        limit = longint'(detect + restore + 2) * timebase + 40 * 16 * NUM_QUEUES;
  logic   [31:0] drops_reg;
  logic   [31:0] value;
  longint        flushed;

  stall_backlog(port, queue, src);
  wait_cycles(phase);
  u_apb.read(REG_QUEUE_DROPS + 16'(gq * 4), drops_reg);
  flushed = model.n_flushed;

  peer_pause(port, prio, -1);
  wait_storm(gq, storms, limit);
  if (storm_events[gq] == storms) begin
    tb_error($sformatf("%s: no storm on queue %0d", what, gq));
    peer_pause_stop(port, prio);
    mac_rate[port] = line_rate(port);
    return;
  end
  void'(storm_in_window(what, storm_cycle[gq] - pause_rise[bit_index], detect, timebase));

  // Arrivals in drop mode are dropped
  drops_before = drop_beats;
  for (int i = 0; i < 3; i++) push_raw(256, src, prio, 32'd1 << port, queue);
  wait_requests_done(20000);
  if (drop_beats - drops_before != 3)
    tb_error($sformatf("%s: %0d of 3 drop-mode arrivals dropped", what, drop_beats - drops_before));

  mac_rate[port] = line_rate(port);
  wait_cycles(500);
  peer_pause_stop(port, prio);
  wait_restore(gq, restores, limit);
  if (restore_events[gq] == restores) begin
    tb_error($sformatf("%s: no restore on queue %0d", what, gq));
    return;
  end
  check_restore(what, restore_cycle[gq] - pause_fall[bit_index], restore, timebase);

  // Served again after the restore
  for (int i = 0; i < 4; i++) push_raw(300, src, prio, 32'd1 << port, queue);
  wait_drained(200000);

  // Three admission drops and one drop per flushed entry
  flushed = model.n_flushed - flushed;
  u_apb.read(REG_QUEUE_DROPS + 16'(gq * 4), value);
  $display("%s: Q_DROPS rose by %0d, %0d entries flushed", what, value - drops_reg, flushed);
  if (value - drops_reg != 3 + flushed)
    tb_error($sformatf("%s: Q_DROPS rose by %0d, expected %0d", what, value - drops_reg, 3 + flushed
             ));
endtask

// The pause lands in the middle of a jumbo frame and of the queue's DRR turn,
// with a lossy queue of the same port backlogged beside it.
task automatic storm_mid_packet(int detect, int restore, int timebase);
  int     port = 7 % NUM_PORTS;
  int     src = (port + 1) % NUM_PORTS;
  int     peer_src = (port + 2) % NUM_PORTS;
  int     queue = queue_of_prio(LOSSLESS_PRIO_A, 0);
  int     peer = queue_of_prio(1, 0);
  int     gq = port * QUEUES_PER_PORT + queue;
  int     bit_index = port * 8 + LOSSLESS_PRIO_A;
  int     storms = storm_events[gq];
  int     restores = restore_events[gq];
  int     peer_before;
  int     peer_after;
  longint start;
  int     queue_quanta                              [] = new[QUEUES_PER_PORT];
  int     group_quanta                              [] = new[CLASS_GROUPS];

  foreach (queue_quanta[q]) queue_quanta[q] = 4 * 9216;
  foreach (group_quanta[g]) group_quanta[g] = 4 * 9216;
  program_quanta(port, queue_quanta, group_quanta);
  model.set_quanta(port, queue_quanta, group_quanta);

  set_mac_line_rates(1);
  gen_on[src]             = 1;
  gen_rate[src]           = -1;
  gen_len[src]            = 9216;
  gen_prio[src]           = LOSSLESS_PRIO_A;
  gen_dest_mode[src]      = DEST_FIXED;
  gen_dest[src]           = port;
  gen_queue[src]          = queue;
  gen_keep[src]           = 3;
  gen_on[peer_src]        = 1;
  gen_rate[peer_src]      = -1;
  gen_len[peer_src]       = 1500;
  gen_prio[peer_src]      = 1;
  gen_dest_mode[peer_src] = DEST_FIXED;
  gen_dest[peer_src]      = port;
  gen_queue[peer_src]     = peer;
  gen_keep[peer_src]      = 4;
  watch_port              = port;
  wait_cycles(20000);

  // Four cells into a jumbo of the lossless queue
  start = cycle;
  while (!(watch_run_queue == queue && watch_pkt_bytes >= 4 * 256) && cycle - start < 200000)
    @(posedge clk);
  if (cycle - start >= 200000) tb_error("storm_mid_packet: the lossless queue never sent");
  peer_pause(port, LOSSLESS_PRIO_A, -1);
  wait_storm(gq, storms, longint'(detect + 2) * timebase + 4 * NUM_QUEUES);
  if (storm_events[gq] == storms) tb_error("storm_mid_packet: no storm");
  else
    void'(storm_in_window(
        "storm_mid_packet", storm_cycle[gq] - pause_rise[bit_index], detect, timebase
    ));

  // The lossy queue keeps its link while the stormed queue is flushed
  peer_before = watch_starts[peer];
  wait_cycles(20000);
  peer_after = watch_starts[peer];
  $display("storm_mid_packet: %0d packets of queue %0d in 20000 cycles of drop mode",
           peer_after - peer_before, peer);
  if (peer_after - peer_before < 20) tb_error("storm_mid_packet: the lossy queue stalled");

  peer_pause_stop(port, LOSSLESS_PRIO_A);
  wait_restore(gq, restores, longint'(restore + 2) * timebase + 40 * 16 * NUM_QUEUES);
  if (restore_events[gq] == restores) tb_error("storm_mid_packet: no restore");
  else
    check_restore("storm_mid_packet", restore_cycle[gq] - pause_fall[bit_index], restore, timebase);
  wait_cycles(5000);
  stop_generators();
  wait_drained(500000);
  watch_port = -1;
endtask

task automatic test_pfc_storm();
  int          configs    [3] [3] = '{'{40, 30, 8}, '{300, 200, 1}, '{2, 2, 384}};
  int          used_queues[$];
  logic [31:0] value;

  watchdog_limit = cycle + 3000000;
  set_mac_line_rates(1);
  for (int c = 0; c < 3; c++) begin
    int detect = configs[c][0];
    int restore = configs[c][1];
    int timebase = configs[c][2];
    set_watchdog(detect, restore, timebase);
    for (int k = 0; k < 4; k++) begin
      int port = (3 * c + 5 * k) % NUM_PORTS;
      int queue = queue_of_prio((k % 2 == 0) ? LOSSLESS_PRIO_A : LOSSLESS_PRIO_B, k / 2);
      int phase = $urandom % (16 * NUM_QUEUES);
      string what = $sformatf(
          "pfc_storm T=%0d D=%0d R=%0d port %0d queue %0d phase %0d",
          timebase,
          detect,
          restore,
          port,
          queue,
          phase
      );
      storm_trial(what, port, queue, phase, detect, restore, timebase);
      used_queues.push_back(port * QUEUES_PER_PORT + queue);
    end
  end
  set_watchdog(40, 30, 8);
  storm_mid_packet(40, 30, 8);
  used_queues.push_back((7 % NUM_PORTS) * QUEUES_PER_PORT + queue_of_prio(LOSSLESS_PRIO_A, 0));

  foreach (used_queues[i]) expect_storm_counts(used_queues[i]);
  u_apb.read(REG_LOSSLESS_DROPS, value);
  if (value != 0) tb_error($sformatf("LOSSLESS_DROPS %0d after drop-mode drops", value));
  expect_idle_buffer("pfc_storm");
endtask

// ============================================================================
// Sticky pause bits and the watchdog enable
// ============================================================================
// Single-cycle pauses every 64 cycles keep a backlogged queue paused at every
// visit, so it storms. Each gap lets the scan slow for at most 64 cycles a
// pass, which the upper bound allows for. Single-cycle pauses 5,000 cycles
// apart are each followed by a visit that finds no pause, so the stamp is
// dropped and no storm comes.
task automatic test_pfc_wd_rules();
  int            detect = 40;
  int            restore = 30;
  int            timebase = 8;
  int            port = 4 % NUM_PORTS;
  int            src = (port + 1) % NUM_PORTS;
  int            queue = queue_of_prio(LOSSLESS_PRIO_A, 0);
  int            gq = port * QUEUES_PER_PORT + queue;
  int            bit_index = port * 8 + LOSSLESS_PRIO_A;
  int            storms;
  int            restores;
  longint        start;
  longint        first_pulse;
  longint        served;
  longint        latency;
  longint        lo = longint'(detect - 1) * timebase + 1;
  longint        hi = longint'(detect) * timebase + 2 * (NUM_QUEUES + 64);
  logic   [31:0] value;

  watchdog_limit = cycle + 2000000;
  set_mac_line_rates(1);
  set_watchdog(detect, restore, timebase);

  // Short pauses that never let the stamp go
  stall_backlog(port, queue, src);
  storms = storm_events[gq];
  start  = cycle;
  peer_pause_train(port, LOSSLESS_PRIO_A, 1, 63, 1000000);
  while (pause_rise[bit_index] < start) @(posedge clk);
  first_pulse = pause_rise[bit_index];
  wait_storm(gq, storms, 20 * hi);
  if (storm_events[gq] == storms) begin
    tb_error("single-cycle pauses every 64 cycles did not storm");
  end else begin
    latency = storm_cycle[gq] - first_pulse;
    $display("pfc_wd_rules: short pauses stormed %0d cycles after the first, window %0d to %0d",
             latency, lo, hi);
    if (latency < lo || latency > hi)
      tb_error($sformatf(
               "short pauses stormed after %0d cycles, outside %0d to %0d", latency, lo, hi));
  end
  mac_rate[port] = line_rate(port);
  peer_pause_stop(port, LOSSLESS_PRIO_A);
  restores = restore_events[gq];
  wait_restore(gq, restores, 100000);
  if (restore_events[gq] == restores) tb_error("no restore after the short pauses");

  // Sparse short pauses
  stall_backlog(port, queue, src);
  storms = storm_events[gq];
  peer_pause_train(port, LOSSLESS_PRIO_A, 1, 4999, 12);
  wait_cycles(12 * 5000);
  $display("pfc_wd_rules: %0d storms under single-cycle pauses 5000 cycles apart",
           storm_events[gq] - storms);
  if (storm_events[gq] != storms) tb_error("sparse single-cycle pauses stormed");

  // Paused in bursts but served between them. The visit after a burst can find
  // the next burst, so only the picks in the gaps drop the stamp.
  mac_rate[port] = line_rate(port);
  set_watchdog(2 * detect, restore, timebase);
  gen_on[src]        = 1;
  gen_rate[src]      = -1;
  gen_len[src]       = 64;
  gen_prio[src]      = LOSSLESS_PRIO_A;
  gen_dest_mode[src] = DEST_FIXED;
  gen_dest[src]      = port;
  gen_queue[src]     = queue;
  gen_keep[src]      = 8;
  watch_port         = port;
  wait_cycles(2000);
  served = watch_starts[queue];
  storms = storm_events[gq];
  peer_pause_train(port, LOSSLESS_PRIO_A, 150, 850, 60);
  wait_cycles(60 * 1000);
  served = watch_starts[queue] - served;
  $display("pfc_wd_rules: %0d storms and %0d packets served under 60 pause bursts",
           storm_events[gq] - storms, served);
  if (storm_events[gq] != storms) tb_error("a queue served between pause bursts stormed");
  if (served < 60 * 10) tb_error("the queue was not served between the pause bursts");
  stop_generators();
  watch_port = -1;
  wait_drained(200000);
  set_watchdog(detect, restore, timebase);
  stall_backlog(port, queue, src);
  storms = storm_events[gq];

  // No storm while disabled, then one counted from the enable
  u_apb.write(REG_WD_CTRL, 0);
  peer_pause(port, LOSSLESS_PRIO_A, -1);
  wait_cycles(20 * detect * timebase);
  $display("pfc_wd_rules: %0d storms in %0d cycles of pause with the watchdog disabled",
           storm_events[gq] - storms, 20 * detect * timebase);
  if (storm_events[gq] != storms) tb_error("storm with the watchdog disabled");
  u_apb.write(REG_WD_CTRL, 1);
  start = cycle;
  wait_storm(gq, storms, 20 * hi);
  if (storm_events[gq] == storms) begin
    tb_error("no storm after the watchdog was enabled");
  end else begin
    latency = storm_cycle[gq] - start;
    $display("pfc_wd_rules: storm %0d cycles after the enable, at most %0d", latency,
             longint'(detect) * timebase + 2 * NUM_QUEUES + 4);
    if (latency > longint'(detect) * timebase + 2 * NUM_QUEUES + 4)
      tb_error($sformatf("storm %0d cycles after the enable", latency));
  end

  // A queue already in drop mode is restored with the watchdog disabled
  u_apb.write(REG_WD_CTRL, 0);
  mac_rate[port] = line_rate(port);
  peer_pause_stop(port, LOSSLESS_PRIO_A);
  restores = restore_events[gq];
  wait_restore(gq, restores, 100000);
  if (restore_events[gq] == restores) tb_error("no restore with the watchdog disabled");
  else
    check_restore("pfc_wd_rules disabled", restore_cycle[gq] - pause_fall[bit_index], restore,
                  timebase);
  u_apb.write(REG_WD_CTRL, 1);

  wait_drained(200000);
  expect_storm_counts(gq);
  u_apb.read(REG_LOSSLESS_DROPS, value);
  if (value != 0) tb_error($sformatf("LOSSLESS_DROPS %0d", value));
  expect_idle_buffer("pfc_wd_rules");
endtask

// ============================================================================
// Two queues on one priority
// ============================================================================
// In build B two queues of a port share each priority. The port also sends on
// that priority into the first queue until its own XOFF is high. The first
// queue storms and the XOFF must fall, and the second storms later once it
// holds packets. The restores of both must leave the XOFF low until neither
// queue is in drop mode.
task automatic test_pfc_shared_prio();
  int          detect = 40;
  int          restore = 30;
  int          timebase = 8;
  int          port = 1;
  int          first = queue_of_prio(LOSSLESS_PRIO_A, 0);
  int          second = queue_of_prio(LOSSLESS_PRIO_A, 1);
  int          gq_first = port * QUEUES_PER_PORT + first;
  int          gq_second = port * QUEUES_PER_PORT + second;
  int          bit_index = port * 8 + LOSSLESS_PRIO_A;
  int          storms_first = storm_events[gq_first];
  int          storms_second = storm_events[gq_second];
  bit          xoff_at_storm;
  logic [31:0] value;

  watchdog_limit = cycle + 1000000;
  if (first == second) begin
    tb_error("no priority has two queues in this build");
    return;
  end
  set_mac_line_rates(1);
  set_watchdog(detect, restore, timebase);

  // Own traffic past the XOFF level, held by a stalled MAC
  mac_rate[port] = 0;
  for (int i = 0; i < 75; i++) push_raw(1024, port, LOSSLESS_PRIO_A, 32'd1 << port, first);
  wait_requests_done(50000);
  wait_cycles(100);
  $display("pfc_shared_prio: XOFF of port %0d priority %0d is %0b before the pause", port,
           LOSSLESS_PRIO_A, xoff_tx[bit_index]);
  if (!xoff_tx[bit_index]) tb_error("XOFF not asserted past the XOFF level");

  peer_pause(port, LOSSLESS_PRIO_A, -1);
  wait_storm(gq_first, storms_first, longint'(detect + 2) * timebase + 4 * NUM_QUEUES);
  xoff_at_storm = xoff_tx[bit_index];
  if (storm_events[gq_first] == storms_first) tb_error("the first queue did not storm");
  else
    void'(storm_in_window(
        "pfc_shared_prio first queue",
        storm_cycle[gq_first] - pause_rise[bit_index],
        detect,
        timebase
    ));
  if (storm_events[gq_second] != storms_second) tb_error("the empty second queue stormed");
  wait_cycles(4);
  if (xoff_tx[bit_index]) tb_error("XOFF still asserted after the storm");

  // The second queue fills while still paused
  for (int i = 0; i < 6; i++)
    push_raw(512, (port + 1) % NUM_PORTS, LOSSLESS_PRIO_A, 32'd1 << port, second);
  wait_requests_done(20000);
  wait_storm(gq_second, storms_second, longint'(detect + 4) * timebase + 40 * NUM_QUEUES);
  if (storm_events[gq_second] == storms_second) tb_error("the second queue did not storm");

  mac_rate[port] = line_rate(port);
  peer_pause_stop(port, LOSSLESS_PRIO_A);
  wait_restore(gq_first, restore_events[gq_first], 100000);
  wait_restore(gq_second, restore_events[gq_second], 100000);
  $display("pfc_shared_prio: storms at %0d and %0d, restores at %0d and %0d", storm_cycle[gq_first],
           storm_cycle[gq_second], restore_cycle[gq_first], restore_cycle[gq_second]);
  if (dropmode_seen[gq_first] || dropmode_seen[gq_second]) tb_error("a queue was not restored");

  wait_drained(200000);
  expect_storm_counts(gq_first);
  expect_storm_counts(gq_second);
  u_apb.read(REG_LOSSLESS_DROPS, value);
  if (value != 0) tb_error($sformatf("LOSSLESS_DROPS %0d", value));
  expect_idle_buffer("pfc_shared_prio");
endtask

// ============================================================================
// Flush under traffic
// ============================================================================
// Queue 4 of one port storms repeatedly while three sources keep appending
// to it and the other queues of the port keep being picked. The egress port
// also sends on priority 4, so its own XOFF is high when the storm comes.
task automatic test_pfc_flush(int rounds);
  int          port = 6;
  int          queue = LOSSLESS_PRIO_B;
  int          prio = model.cfg_prio_map[queue];
  int          gq = port * QUEUES_PER_PORT + queue;
  int          detect = 200;
  int          restore = 50;
  int          timebase = 4;
  int          sources                             [3] = '{0, 1, port};
  int          storms;
  int          restores;
  logic [31:0] value;

  watchdog_limit = cycle + 4000000;
  set_watchdog(detect, restore, timebase);
  set_mac_line_rates(2);
  xoff_delay = 100;
  foreach (sources[i]) begin
    int s = sources[i];
    gen_on[s]        = 1;
    gen_rate[s]      = -1;
    gen_len_mode[s]  = (i == 1) ? LEN_FIXED : LEN_MIXED;
    gen_len[s]       = 64;
    gen_len_max[s]   = 4000;
    gen_prio[s]      = prio;
    gen_dest_mode[s] = DEST_FIXED;
    gen_dest[s]      = port;
    gen_queue[s]     = queue;
  end
  for (int s = 2; s < 5; s++) begin
    gen_on[s]        = 1;
    gen_rate[s]      = -1;
    gen_len_mode[s]  = LEN_MIXED;
    gen_len_max[s]   = 3000;
    gen_prio[s]      = s - 2;
    gen_dest_mode[s] = DEST_FIXED;
    gen_dest[s]      = port;
    gen_queue[s]     = s - 2;
    gen_keep[s]      = 6;
  end

  for (int r = 0; r < rounds; r++) begin
    string what = $sformatf("pfc_flush round %0d", r);
    storms   = storm_events[gq];
    restores = restore_events[gq];
    wait_cycles(500 + $urandom % 3000);
    peer_pause(port, prio, -1);
    wait_storm(gq, storms, longint'(detect + 2) * timebase + 4 * NUM_QUEUES);
    if (storm_events[gq] == storms) begin
      tb_error($sformatf("%s: no storm", what));
      break;
    end
    void'(storm_in_window(what, storm_cycle[gq] - pause_rise[port*8+prio], detect, timebase));
    wait_cycles(100 + $urandom % 1500);
    peer_pause_stop(port, prio);
    wait_restore(gq, restores, longint'(restore + 2) * timebase + 40 * 16 * NUM_QUEUES);
    if (restore_events[gq] == restores) begin
      tb_error($sformatf("%s: no restore", what));
      break;
    end
    check_restore(what, restore_cycle[gq] - pause_fall[port*8+prio], restore, timebase);
  end

  stop_generators();
  wait_drained(1000000);
  $display("pfc_flush: %0d storms, %0d with the port's own XOFF high, %0d packets flushed",
           storm_events[gq], storms_with_xoff, model.n_flushed);
  $display("pfc_flush: %0d drop-mode drops", model.n_dropmode_drops);
  if (model.n_flushed == 0) tb_error("no packet was flushed");
  if (storms_with_xoff == 0) tb_error("no storm met an asserted XOFF");
  u_apb.read(REG_QUEUE_DROPS + 16'(gq * 4), value);
  $display("pfc_flush: Q_DROPS %0d, model %0d to %0d", value, model.q_drops_lo[gq],
           model.q_drops_hi[gq]);
  if (value < model.q_drops_lo[gq] || value > model.q_drops_hi[gq])
    tb_error($sformatf(
             "Q_DROPS %0d outside %0d to %0d", value, model.q_drops_lo[gq], model.q_drops_hi[gq]));
  u_apb.read(REG_LOSSLESS_DROPS, value);
  $display("pfc_flush: LOSSLESS_DROPS %0d, model %0d to %0d", value, model.lossless_drops_lo,
           model.lossless_drops_hi);
  if (value < model.lossless_drops_lo || value > model.lossless_drops_hi)
    tb_error($sformatf(
             "LOSSLESS_DROPS %0d outside %0d to %0d",
             value,
             model.lossless_drops_lo,
             model.lossless_drops_hi
             ));
  expect_storm_counts(gq);
  expect_idle_buffer("pfc_flush");
endtask

// ============================================================================
// Reset during a flush
// ============================================================================
// The reset lands a few cycles after the storm, while the release walker is
// freeing the detached list. Afterwards every cell must be free, the counters
// clear, and a new storm and restore must work.
task automatic test_pfc_reset_flush();
  int port = 6;
  int queue = queue_of_prio(LOSSLESS_PRIO_B, 0);
  int gq = port * QUEUES_PER_PORT + queue;
  int storms;

  watchdog_limit = cycle + 2000000;
  for (int round = 0; round < 3; round++) begin
    set_watchdog(25, 25, 4);
    set_mac_line_rates(2);
    for (int s = 0; s < 4; s++) begin
      gen_on[s]        = 1;
      gen_rate[s]      = -1;
      gen_len_mode[s]  = LEN_MIXED;
      gen_len_max[s]   = 9216;
      gen_prio[s]      = (s < 2) ? LOSSLESS_PRIO_B : s - 2;
      gen_dest_mode[s] = DEST_FIXED;
      gen_dest[s]      = port;
      gen_queue[s]     = (s < 2) ? queue : s - 2;
      gen_keep[s]      = (s < 2) ? 0 : 6;
    end
    wait_cycles(2000 + $urandom % 1000);
    storms = storm_events[gq];
    peer_pause(port, LOSSLESS_PRIO_B, -1);
    wait_storm(gq, storms, 4000);
    if (storm_events[gq] == storms) tb_error($sformatf("reset_flush round %0d: no storm", round));
    wait_cycles(round * 20);
    peer_pause_stop(port, LOSSLESS_PRIO_B);
    reset_now($sformatf("%0d cycles into a flush", round * 20));
    wait_drained(200000);
    expect_idle_buffer("pfc_reset_flush");
  end

  // The watchdog after the resets
  set_watchdog(25, 25, 4);
  storm_trial("pfc_reset_flush after the resets", port, queue, 0, 25, 25, 4);
  expect_storm_counts(gq);
  expect_idle_buffer("pfc_reset_flush");
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic pfc_tests(input string name, output bit found);
  found = 1;
  case (name)
    "pfc_line_rate", "pfc_headroom", "pfc_storm", "pfc_flush", "pfc_wd_rules", "pfc_shared_prio",
        "pfc_reset_flush":
    start_pfc_monitor();
    default: begin
      found = 0;
      return;
    end
  endcase
  case (name)
    "pfc_line_rate":   test_pfc_line_rate(200000);
    "pfc_headroom":    test_pfc_headroom();
    "pfc_storm":       test_pfc_storm();
    "pfc_wd_rules":    test_pfc_wd_rules();
    "pfc_shared_prio": test_pfc_shared_prio();
    "pfc_reset_flush": test_pfc_reset_flush();
    default:           test_pfc_flush(6);
  endcase
endtask
