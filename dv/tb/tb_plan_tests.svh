// ============================================================================
// tb_plan_tests.svh : test-plan gap and hazard tests
// ============================================================================

// ============================================================================
// Registers
// ============================================================================
localparam bit [15:0] PLAN_Q_DROPS = 16'h2000;
localparam bit [31:0] COUNT_MAX = 32'hFFFF_FFFF;

// ============================================================================
// Cover points seen through the reference model
// ============================================================================
// The model knows a group's counts exactly when no release is in flight,
// so these pulses mark decisions whose outcome the model has fixed.
longint plan_min_crossings;
longint plan_hdrm_exact;
logic   plan_min_pulse;
logic   plan_hdrm_pulse;
logic   plan_copy_xoff_only;

always @(posedge clk) begin
  plan_min_pulse  <= model.n_min_crossings != plan_min_crossings;
  plan_hdrm_pulse <= model.n_hdrm_exact != plan_hdrm_exact;
  plan_min_crossings = model.n_min_crossings;
  plan_hdrm_exact    = model.n_hdrm_exact;
  plan_copy_xoff_only <= 1'b0;
  if (rst_n) begin
    for (int g = 0; g < NUM_PORTS * 8; g++)
    if (xoff_tx[g] && model.copy_xoff[g] == XOFF_HIGH && model.xoff[g] == XOFF_LOW)
      plan_copy_xoff_only <= 1'b1;
  end
end

cp_min_crossing :
cover property (@(posedge clk) disable iff (!rst_n) plan_min_pulse)
  rp_cover_pkg::hit("cp_min_crossing");

cp_headroom_exact_jumbo :
cover property (@(posedge clk) disable iff (!rst_n) plan_hdrm_pulse)
  rp_cover_pkg::hit("cp_headroom_exact_jumbo");

cp_copy_xoff_only :
cover property (@(posedge clk) disable iff (!rst_n) plan_copy_xoff_only)
  rp_cover_pkg::hit("cp_copy_xoff_only");

// ============================================================================
// Channel monitors
// ============================================================================
// The copy flag is the top bit of a QD of ID_W + PORT_W + 19 bits
localparam int PLAN_ID_W = (CELL_W > $clog2(COPY_ENTRIES)) ? CELL_W : $clog2(COPY_ENTRIES);
localparam int APP_COPY_BIT = PLAN_ID_W + PORT_W + 18;

bit     plan_watch;
longint plan_descriptors;
longint plan_copy_appends;
longint plan_appends;
longint plan_dequeue_releases;
longint plan_walker_releases;

always @(posedge clk) begin
  if (rst_n && plan_watch) begin
    if (dut.u_mcast.m_dsc_valid && dut.u_mcast.m_dsc_ready) plan_descriptors++;
    if (dut.u_mcast.m_app_valid && dut.u_mcast.m_app_ready) begin
      plan_appends++;
      if (dut.u_mcast.m_app_qd[APP_COPY_BIT]) plan_copy_appends++;
    end
    if (dut.u_admit.ird_valid) plan_dequeue_releases++;
    if (dut.u_admit.irw_valid) plan_walker_releases++;
  end
end

// ============================================================================
// Multicast left with one destination by its egress thresholds
// ============================================================================
// The ingress group has no minimum, so every cell goes to the shared pool and
// meets the egress thresholds. With a pool of 64 free cells a 10-cell packet
// passes alpha 8 and fails alpha 1/16, so only the first destination admits
// it and the packet must travel as a unicast entry.
task automatic test_mc_single_threshold();
  string         name = "mc_single_threshold";
  int            src = 0;
  int            queue_index = 1;
  int            ports                                [3];
  int            packets = 20;
  int            len = 10 * 256;
  int            pool = 64;
  longint        multicast_before = model.n_multicast;
  longint        partial_before = model.n_partial;
  longint        drops_before = drop_beats;
  logic   [31:0] value;
  logic   [31:0] dest;

  watchdog_limit = cycle + 400000;
  for (int i = 0; i < 3; i++) ports[i] = 1 + i;
  dest = (32'd1 << ports[0]) | (32'd1 << ports[1]) | (32'd1 << ports[2]);

  set_shared_size(pool);
  set_profile(2, 0, 0, 0, 0);
  set_group_profile(src, 0, 2);
  mc_set_alpha(ports[0] * QUEUES_PER_PORT + queue_index, 7);
  mc_set_alpha(ports[1] * QUEUES_PER_PORT + queue_index, 0);
  mc_set_alpha(ports[2] * QUEUES_PER_PORT + queue_index, 0);
  set_mac_unlimited();

  // One packet at a time, so the pool is empty at every decision
  plan_watch = 1;
  for (int i = 0; i < packets; i++) begin
    push_raw(len, src, 0, dest, queue_index);
    wait_drained(20000);
  end
  plan_watch = 0;

  $display("%s: %0d requests, %0d drop beats, %0d appends, %0d copy appends, %0d descriptors", name,
           packets, drop_beats - drops_before, plan_appends, plan_copy_appends, plan_descriptors);
  $display("%s: ingress releases %0d from m_deq and %0d from the walker", name,
           plan_dequeue_releases, plan_walker_releases);
  if (drop_beats != drops_before) tb_error("a packet with one passing destination was dropped");
  if (model.n_partial - partial_before != packets)
    tb_error($sformatf(
             "model saw %0d of %0d partial admissions", model.n_partial - partial_before, packets));
  if (model.n_multicast != multicast_before)
    tb_error("model took a single admitted destination as multicast");
  if (plan_appends != packets)
    tb_error($sformatf("%0d appends for %0d packets", plan_appends, packets));
  if (plan_copy_appends != 0 || plan_descriptors != 0)
    tb_error("a packet with one admitted destination took a copy entry");
  if (plan_walker_releases != 0 || plan_dequeue_releases != packets)
    tb_error("cells of a unicast entry were not released from m_deq");

  // One drop on each refused destination per packet
  for (int i = 0; i < 3; i++) begin
    int gq = ports[i] * QUEUES_PER_PORT + queue_index;
    int expected = (i == 0) ? 0 : packets;
    u_apb.read(PLAN_Q_DROPS + 16'(gq * 4), value);
    $display("%s: Q_DROPS[%0d] %0d, expected %0d", name, gq, value, expected);
    if (value != expected)
      tb_error($sformatf("Q_DROPS[%0d] %0d, expected %0d", gq, value, expected));
    if (model.q_drops_lo[gq] != expected || model.q_drops_hi[gq] != expected)
      tb_error($sformatf(
               "model counts %0d to %0d drops on queue %0d",
               model.q_drops_lo[gq],
               model.q_drops_hi[gq],
               gq
               ));
  end
  expect_idle_buffer(name);
endtask

// ============================================================================
// Counter saturation
// ============================================================================
// The Q_DROPS and Q_MARKS words of queues 0 to 127 sit in the first register
// file macro of the traffic counters in build A, and build B has no such
// macro, so the load is left out of its compile. Both halves of a word are loaded, so the
// test does not depend on which half holds Q_DROPS.
bit     sat_watch;
int     sat_queue;
longint sat_events;
longint sat_events_at_access;
bit     sat_access_met;

always @(posedge clk) begin
  if (rst_n && sat_watch) begin
    automatic bit access = s_apb_psel && s_apb_penable && !s_apb_pready;
    automatic bit event_now = dut.u_csr.evt_q_drop[sat_queue];
    if (access) begin
      sat_events_at_access = sat_events;
      sat_access_met       = event_now;
    end
    if (event_now) sat_events++;
  end
end

task automatic sat_preload(int gq, logic [31:0] value);
`ifndef RP_TB_BUILD_B
  dut.u_csr.u_events.u_traffic.u_ram.g_macro.g_row_inst[0].g_col_inst[0]
      .g_big.u_macro.u_model.mem[gq] = {
    value, value
  };
  dut.u_csr.u_events.u_traffic.u_ram.g_macro.g_row_inst[0].g_col_inst[0]
      .g_big.u_macro.u_model.written[gq] = '1;
  dut.u_csr.u_events.u_traffic.u_chk.count[0][gq] = value;
  dut.u_csr.u_events.u_traffic.u_chk.count[1][gq] = value;
`endif
endtask

// A read under the drop stream returns the base plus every event before its
// access cycle, held at the maximum
task automatic sat_read(string phase, longint base, longint events_from, inout int met);
  logic   [31:0] value;
  longint        expected;
  u_apb.read(PLAN_Q_DROPS + 16'(sat_queue * 4), value);
  expected = base + sat_events_at_access - events_from;
  if (expected > COUNT_MAX) expected = COUNT_MAX;
  if (sat_access_met) met++;
  if (value != expected)
    tb_error($sformatf(
             "%s: Q_DROPS read %h, expected %h (%0d events before the access)",
             phase,
             value,
             expected,
             sat_events_at_access - events_from
             ));
endtask

// A clearing write under the drop stream: the event of its access cycle is
// lost and counting restarts from the next cycle
task automatic sat_clear(output longint events_from, inout int met);
  u_apb.write(PLAN_Q_DROPS + 16'(sat_queue * 4), 32'h0);
  events_from = sat_events_at_access + sat_access_met;
  if (sat_access_met) met++;
endtask

task automatic sat_stream(string phase, int drops, longint base, longint events_from, int src,
                          int port, int queue_index, inout int met);
  push_drops(drops, src, port, queue_index);
  while (raw_q.size() != 0) sat_read(phase, base, events_from, met);
endtask

task automatic test_counter_saturation();
  int            src = 2;
  int            port = 5;
  int            queue_index = 1;
  longint        events_from;
  int            read_met = 0;
  int            clear_met = 0;
  logic   [31:0] value;

  watchdog_limit = cycle + 400000;
  if (BUILD != `RP_BUILD_A) begin
    tb_error("the register file path of this test is that of build A");
    return;
  end
  sat_queue = port * QUEUES_PER_PORT + queue_index;
  drop_setup(src);
  sat_watch = 1;

  // One drain writes the word and marks the counter written
  push_drops(1, src, port, queue_index);
  wait_drained(20000);
  wait_cycles(600);
  u_apb.expect_read(PLAN_Q_DROPS + 16'(sat_queue * 4), 1);

  // Loaded 16 below the maximum, then driven past it at one drop per cycle.
  // The load also goes into the counter checker's own counts, so its read
  // check stays on.
  sat_preload(sat_queue, 32'hFFFF_FFF0);
  events_from = sat_events;
  u_apb.expect_read(PLAN_Q_DROPS + 16'(sat_queue * 4), 32'hFFFF_FFF0);
  sat_stream("crossing the maximum", 60, 32'hFFFF_FFF0, events_from, src, port, queue_index,
             read_met);
  wait_drained(20000);
  wait_cycles(600);
  u_apb.read(PLAN_Q_DROPS + 16'(sat_queue * 4), value);
  $display("counter_saturation: Q_DROPS %h after %0d drops from 0xFFFFFFF0", value,
           sat_events - events_from);
  if (value != COUNT_MAX) tb_error($sformatf("Q_DROPS %h did not hold at the maximum", value));

  // Held at the maximum through further drains
  push_drops(300, src, port, queue_index);
  wait_drained(20000);
  wait_cycles(600);
  u_apb.expect_read(PLAN_Q_DROPS + 16'(sat_queue * 4), COUNT_MAX);

  // Reads and clears that meet drops of the stream
  push_drops(400, src, port, queue_index);
  wait_cycles(20);
  for (int i = 0; i < 6; i++) begin
    sat_read("saturated under the stream", COUNT_MAX, events_from, read_met);
  end
  sat_clear(events_from, clear_met);
  for (int i = 0; i < 10; i++) sat_read("after a clear", 0, events_from, read_met);
  sat_clear(events_from, clear_met);
  while (raw_q.size() != 0) sat_read("after a second clear", 0, events_from, read_met);
  wait_drained(20000);
  wait_cycles(600);
  sat_read("after the stream", 0, events_from, read_met);

  // Loaded 3 below the maximum, then a clear at the maximum under the stream
  sat_preload(sat_queue, 32'hFFFF_FFFC);
  events_from = sat_events;
  push_drops(200, src, port, queue_index);
  for (int i = 0; i < 4; i++) sat_read("near the maximum", 32'hFFFF_FFFC, events_from, read_met);
  sat_clear(events_from, clear_met);
  while (raw_q.size() != 0) sat_read("cleared at the maximum", 0, events_from, read_met);
  wait_drained(20000);
  wait_cycles(600);
  sat_read("after the last stream", 0, events_from, read_met);
  sat_watch = 0;

  $display("counter_saturation: %0d reads and %0d clears met a drop in their access cycle",
           read_met, clear_met);
  if (read_met == 0) tb_error("no read met a drop in its access cycle");
  if (clear_met == 0) tb_error("no clear met a drop in its access cycle");
endtask

// ============================================================================
// Admission with releases of one group next to its requests
// ============================================================================
// Group (3, 3) is lossless with a minimum of 8, XOFF at 20 and a headroom of
// one jumbo frame. A lossy group fills the shared pool of 32 cells, so
// decisions of the lossless group fall on every boundary. Its unicast cells
// are released from m_deq and its multicast cells by the walker, so both
// release channels meet its requests.
localparam int MEET_SRC = 3;
localparam int MEET_PRIO = 3;
localparam int MEET_LOSSY_SRC = 6;

int both_releases;

always @(posedge clk) begin
  if (rst_n && dut.u_admit.ird_valid && dut.u_admit.irw_valid &&
      int'(dut.u_admit.ird_port) == MEET_SRC && int'(dut.u_admit.ird_pg) == MEET_PRIO &&
      int'(dut.u_admit.irw_port) == MEET_SRC && int'(dut.u_admit.irw_pg) == MEET_PRIO)
    both_releases++;
end

task automatic meet_push(bit lossless_only);
  int pick = $urandom % 8;
  int len;
  if (!lossless_only && pick == 0) begin
    push_raw(rand_range(64, 3000), MEET_LOSSY_SRC, 0, 32'd1 << 8, 0);
    return;
  end
  len = (pick == 1) ? 9216 : rand_range(1, 2048);
  if (pick >= 2 && pick <= 4) push_raw(rand_range(1, 1024), MEET_SRC, MEET_PRIO, 32'h6, 3);
  else push_raw(len, MEET_SRC, MEET_PRIO, 32'd1 << 5, 3);
endtask

// Exact boundaries with nothing in flight. The egress MAC is stalled and its
// credits are taken by lossy cells, so no cell of the group leaves while it
// is probed. Lossy cells left over stay in the pool and the model counts them.
task automatic meet_probe(int round);
  int            group = MEET_SRC * 8 + MEET_PRIO;
  int            steps                            [5] = '{4, 6, 18, 36, 1};
  bit            dropped                          [5] = '{0, 0, 0, 0, 1};
  longint        drops_before;
  logic   [31:0] value;

  mac_rate[5] = 0;
  for (int i = 0; i < CREDITS; i++) push_raw(64, 7, 0, 32'd1 << 5, 0);
  wait_requests_done(20000);
  wait_cycles(200);

  // Minimum filled to 4, crossed by 6, shared to the XOFF level, headroom
  // filled exactly by a jumbo frame, then one cell over
  for (int i = 0; i < 5; i++) begin
    drops_before = drop_beats;
    push_raw(steps[i] * 256, MEET_SRC, MEET_PRIO, 32'd1 << 5, 3);
    wait_requests_done(20000);
    wait_cycles(10);
    if ((drop_beats != drops_before) != dropped[i])
      tb_error($sformatf(
               "round %0d: %0d cells %s",
               round,
               steps[i],
               dropped[i] ? "admitted over a full headroom" : "dropped"
               ));
    if (i == 1) begin
      u_apb.read(REG_SHARED_USED, value);
      if (model.shared_lo() != model.shared_hi() || value != model.shared_lo())
        tb_error($sformatf(
                 "round %0d: SHARED_USED %0d after the minimum crossing, model %0d",
                 round,
                 value,
                 model.shared_lo()
                 ));
    end
    if (i == 2 && !xoff_tx[group]) tb_error($sformatf("round %0d: XOFF low at its level", round));
  end
  $display("admit_meet: round %0d, boundaries probed with the group at %0d cells", round,
           model.used[group]);
  mac_rate[5] = line_rate(5) * 4;
endtask

task automatic test_admit_meet();
  int            group = MEET_SRC * 8 + MEET_PRIO;
  int            rounds = 6;
  longint        start;
  logic   [31:0] value;

  watchdog_limit = cycle + 1500000;
  set_shared_size(32);
  set_profile(2, 8, 36, 20, 10);
  set_group_profile(MEET_SRC, MEET_PRIO, 2);
  set_mac_line_rates(4);

  for (int round = 0; round < rounds; round++) begin
    // Requests paced near the drain rate while every release channel is busy.
    // Under XOFF the group keeps sending now and then, so headroom fills.
    start = cycle;
    while (cycle - start < 4000) begin
      if (raw_q.size() == 0 && (!xoff_tx[group] || ($urandom % 64) == 0)) begin
        meet_push(0);
        wait_cycles($urandom % 24);
      end
      @(posedge clk);
    end
    wait_drained(400000);
    expect_idle_buffer($sformatf("admit_meet round %0d", round));

    meet_probe(round);

    // Releases of the probe cells meet requests sent back to back
    start = cycle;
    while (cycle - start < 600) begin
      if (raw_q.size() < 2) meet_push(1);
      @(posedge clk);
    end
    wait_drained(400000);
    expect_idle_buffer($sformatf("admit_meet round %0d", round));
    if (xoff_tx[group]) tb_error("XOFF still asserted after the drain");
  end

  // Single cells of the group leave at once from port 6 while its multicast
  // copies are freed by the walker, so both release channels fire together
  // next to its requests
  set_mac_unlimited();
  both_releases = 0;
  start         = cycle;
  while (cycle - start < 3000) begin
    if (raw_q.size() < 2) begin
      if (($urandom % 4) == 0) push_raw(64, MEET_SRC, MEET_PRIO, 32'h6, 3);
      else push_raw(64, MEET_SRC, MEET_PRIO, 32'd1 << 6, 3);
    end
    @(posedge clk);
  end
  wait_drained(400000);
  expect_idle_buffer("admit_meet both release channels");
  $display("admit_meet: both release channels of the group in %0d cycles", both_releases);
  if (both_releases == 0) tb_error("the two release channels never met on the group");

  u_apb.read(REG_LOSSLESS_DROPS, value);
  $display("admit_meet: LOSSLESS_DROPS %0d, model %0d to %0d, %0d decisions between bounds", value,
           model.lossless_drops_lo, model.lossless_drops_hi, model.n_in_between);
  if (value < model.lossless_drops_lo || value > model.lossless_drops_hi)
    tb_error($sformatf(
             "LOSSLESS_DROPS %0d outside the model's %0d to %0d",
             value,
             model.lossless_drops_lo,
             model.lossless_drops_hi
             ));
endtask

// ============================================================================
// Watchdog visits against picks and pause changes
// ============================================================================
// A pause of another port's lossless priority, on a port with no backlog,
// keeps the scan at one queue per cycle. Each trial pauses a backlogged
// lossless queue, lifts the pause for 16 cycles at a swept offset, and
// pauses it again until it storms. With credits the queue is picked in the
// gap and its stamp must restart from that pick. Without credits it is not
// picked and its stamp must survive the gap.
localparam int WD_GAP = 16;

// Picks, backlog and storm are stamped in one block, so their cycles compare
bit     wd_watch;
int     wd_queue;
longint wd_last_pick;
int     wd_picks;
longint wd_backlog_from;
longint wd_storm;

always @(posedge clk) begin
  if (rst_n && wd_watch) begin
    if (dut.u_sched.pick_valid && int'(dut.u_sched.pick_queue) == wd_queue) begin
      wd_last_pick = cycle;
      wd_picks++;
    end
    if (wd_backlog_from < 0 && dut.u_qmgr.q_nonempty[wd_queue]) wd_backlog_from = cycle;
    if (wd_storm < 0 && dut.u_pfcwd.evt_q_storm[wd_queue]) wd_storm = cycle;
  end
end

task automatic wd_trial(int trial, int port, int queue_index, int offset, bit picked, int detect,
                        inout int late, inout int early, input int before_visit = -1);
  int     prio = model.cfg_prio_map[queue_index];
  int     bit_index = port * 8 + prio;
  int     gq = port * QUEUES_PER_PORT + queue_index;
  int     src = (port + 1) % NUM_PORTS;
  int     storms = storm_events[gq];
  int     restores = restore_events[gq];
  int     period = NUM_QUEUES;
  longint t0;
  longint t1;
  longint lo;
  longint hi;
  longint latency;

  // Credits stay with the MAC that never drains, so the queue is not picked
  if (!picked) begin
    mac_unlimited[port] = 0;
    mac_rate[port]      = 0;
    for (int i = 0; i < CREDITS; i++) push_raw(64, src, 0, 32'd1 << port, 0);
    wait_requests_done(20000);
    wait_cycles(100);
  end

  wd_queue        = gq;
  wd_last_pick    = -1;
  wd_backlog_from = -1;
  wd_storm        = -1;
  wd_picks        = 0;
  wd_watch        = 1;
  peer_pause(port, prio, -1);
  wait_cycles(4);
  for (int i = 0; i < 24; i++) push_raw(64, src, prio, 32'd1 << port, queue_index);
  wait_requests_done(20000);
  t0 = wd_backlog_from;

  // Gap in the pause at the swept offset, then a pause that lasts
  while (cycle < t0 + offset) @(posedge clk);

  // The gap can also be placed a set number of cycles before the visit
  if (before_visit >= 0)
    while ((gq - int'(dut.u_pfcwd.scan_global) + period) % period != before_visit) @(posedge clk);
  peer_pause_stop(port, prio);
  wait_cycles(WD_GAP);
  peer_pause(port, prio, -1);
  t1 = cycle;
  wait_storm(gq, storms, longint'(detect) + 4 * period + 4000);
  wait_cycles(2);
  wd_watch = 0;

  if (wd_storm < 0) begin
    tb_error($sformatf("wd_phase trial %0d: no storm", trial));
  end else if (picked) begin
    if (wd_picks == 0) tb_error($sformatf("wd_phase trial %0d: not picked in the gap", trial));
    lo = wd_last_pick + detect;
    hi = ((wd_last_pick > t1) ? wd_last_pick : t1) + detect + 2 * period;
    latency = wd_storm - wd_last_pick;
    if (wd_storm < lo) early++;
    if (wd_storm > hi) late++;
    if (wd_storm < lo || wd_storm > hi)
      tb_error($sformatf(
               "wd_phase trial %0d: storm %0d cycles after the last pick, outside %0d to %0d",
               trial,
               latency,
               detect,
               hi - wd_last_pick
               ));
  end else begin
    if (wd_picks != 0) tb_error($sformatf("wd_phase trial %0d: picked without credits", trial));
    lo = t0 + detect;
    hi = t0 + detect + 2 * period;
    if (wd_storm < lo) early++;
    if (wd_storm > hi) late++;
    if (wd_storm < lo || wd_storm > hi)
      tb_error($sformatf(
               "wd_phase trial %0d: storm %0d cycles after the backlog, outside %0d to %0d",
               trial,
               wd_storm - t0,
               detect,
               detect + 2 * period
               ));
  end

  $display("wd_phase: trial %0d, gap at %0d, %0d picks, storm %0d cycles after the backlog", trial,
           offset, wd_picks, wd_storm - t0);

  // Restore, then drain before the next trial
  peer_pause_stop(port, prio);
  set_mac_unlimited();
  wait_restore(gq, restores, 40000);
  if (restore_events[gq] == restores) tb_error($sformatf("wd_phase trial %0d: no restore", trial));
  wait_drained(100000);
endtask

task automatic test_wd_phase();
  int period = NUM_QUEUES;
  int hold = 2 * period + 20;
  int detect = hold + WD_GAP + 60;
  int port = 1;
  int keeper = NUM_PORTS - 1;
  int queue_index = queue_of_prio(LOSSLESS_PRIO_A, 0);
  int late = 0;
  int early = 0;

  watchdog_limit = cycle + longint'(period) * 6000 + 400000;
  start_pfc_monitor();
  set_watchdog(detect, 20, 1);
  set_mac_unlimited();
  peer_pause(keeper, LOSSLESS_PRIO_B, -1);
  wait_cycles(100);

  // The gap steps by 3 cycles over one scan period, picked and not picked in
  // turn. Each picked gap holds several picks 4 cycles apart.
  for (int trial = 0; 3 * trial < period; trial++)
    wd_trial(trial, port, queue_index, hold + 3 * trial, (trial % 2) == 0, detect, late, early);

  $display("wd_phase: %0d trials, detection %0d cycles, %0d storms early, %0d late",
           (period + 2) / 3, detect, early, late);
  peer_pause_stop(keeper, LOSSLESS_PRIO_B);
  wait_drained(100000);
  expect_storm_counts(port * QUEUES_PER_PORT + queue_index);
endtask

// Picks that land in the write cycle of the queue's visit. The gap opens a
// swept number of cycles before the visit, so one of the picks in the gap
// meets the write after the visit has read the queue as watched.
localparam int VISIT_TRIALS = 16;

function automatic longint unsigned visit_pick_hits();
  if (!rp_cover_pkg::hits.exists("cp_pick_in_visit_write")) return 0;
  return rp_cover_pkg::hits["cp_pick_in_visit_write"];
endfunction

task automatic test_wd_visit_pick();
  int period = NUM_QUEUES;
  int hold = 2 * period + 20;
  int detect = hold + WD_GAP + 60;
  int port = 1;
  int keeper = NUM_PORTS - 1;
  int queue_index = queue_of_prio(LOSSLESS_PRIO_A, 0);
  int late = 0;
  int early = 0;
  longint unsigned hits_before;
  longint unsigned hits;

  watchdog_limit = cycle + longint'(period) * 3000 + 400000;
  start_pfc_monitor();
  set_watchdog(detect, 20, 1);
  set_mac_unlimited();
  peer_pause(keeper, LOSSLESS_PRIO_B, -1);
  wait_cycles(100);

  hits_before = visit_pick_hits();
  for (int trial = 0; trial < VISIT_TRIALS; trial++)
    wd_trial(trial, port, queue_index, hold, 1'b1, detect, late, early, trial + 1);
  hits = visit_pick_hits() - hits_before;

  $display("wd_visit_pick: %0d trials, %0d storms early, %0d late, %0d picks in a visit write",
           VISIT_TRIALS, early, late, hits);
  if (hits == 0) tb_error("no pick met the write cycle of a visit that read the queue as watched");
  peer_pause_stop(keeper, LOSSLESS_PRIO_B);
  wait_drained(100000);
  expect_storm_counts(port * QUEUES_PER_PORT + queue_index);
endtask

// ============================================================================
// Calendar rewritten under backlog
// ============================================================================
// Every port is filled behind stalled MACs, the MACs are released, and the
// calendar and its length are rewritten in the middle of the backlog. Each
// window must follow its own calendar and no port may run empty or stop.
task automatic rewrite_window(string name, int slots[], longint window);
  int     count     [NUM_PORTS];
  int     off = 0;
  longint total = 0;

  foreach (slots[s]) count[slots[s]]++;
  foreach (cal_picks[p]) cal_picks[p] = 0;
  foreach (backlog_min[p]) backlog_min[p] = -1;
  cal_watch     = 1;
  backlog_watch = 1;
  wait_cycles(window);
  cal_watch     = 0;
  backlog_watch = 0;

  foreach (cal_picks[p]) total += cal_picks[p];
  for (int p = 0; p < NUM_PORTS; p++) begin
    real share = real'(cal_picks[p]) / real'(total);
    real expected = real'(count[p]) / real'(slots.size());
    $display("%s: port %0d with %0d of %0d slots took %.4f of %0d picks, expected %.4f", name, p,
             count[p], slots.size(), share, total, expected);
    if (share < expected - 0.01 || share > expected + 0.01) off++;
    if (backlog_min[p] < 1) tb_error($sformatf("%s: port %0d ran empty in the window", name, p));
    if (count[p] != 0 && cal_picks[p] == 0) tb_error($sformatf("%s: port %0d stopped", name, p));
  end
  if (off != 0) tb_error($sformatf("%s: %0d ports off their calendar share", name, off));
endtask

task automatic test_calendar_rewrite();
  int reset_slots[] = new[42];
  int new_slots[] = new[24];
  int window = 1500;

  watchdog_limit = cycle + 600000;
  if (NUM_PORTS != 18) begin
    tb_error("the calendar rewrite test is written for the 18 ports of build A");
    return;
  end

  // Reset calendar first, then ports 0 to 15 once and the 25 GbE ports four
  // times each, in 24 slots
  for (int s = 0; s < 42; s++) begin
    logic [31:0] value;
    u_apb.read(REG_CAL_SLOT + 16'(s * 4), value);
    reset_slots[s] = value;
  end
  foreach (new_slots[s]) new_slots[s] = (s % 3 == 2) ? 16 + (s / 3) % 2 : (s / 3) * 2 + s % 3;

  for (int p = 0; p < MAX_PORTS; p++) mac_rate[p] = 0;
  for (int p = 0; p < NUM_PORTS; p++) mac_unlimited[p] = 0;
  for (int p = 0; p < NUM_PORTS; p++)
    for (int i = 0; i < ((p >= 16) ? 700 : 220); i++) push_raw(64, p, 0, 32'd1 << p, i % 4);
  while (raw_q.size() != 0 || s_enq_valid) @(posedge clk);
  wait_cycles(200);

  set_mac_unlimited();
  wait_cycles(100);
  rewrite_window("calendar_rewrite before", reset_slots, window);
  program_calendar(new_slots);
  wait_cycles(100);
  rewrite_window("calendar_rewrite after", new_slots, window);
  wait_drained(400000);
endtask

// ============================================================================
// Resets cutting multicast, walker and XOFF activity
// ============================================================================
task automatic test_reset_classes();
  bit     [31:0] all_ports = (32'd1 << NUM_PORTS) - 1;
  longint        start;
  int            src = 4;
  int            egress = 9 % NUM_PORTS;

  watchdog_limit = cycle + 600000;
  set_mac_line_rates(1);

  // Copies of a wide multicast packet in creation
  start = cycle;
  while (!(dut.u_mcast.s_pkt_valid && $countones(
      dut.u_mcast.s_pkt_dest
  ) >= 2) && cycle - start < 20000) begin
    if (raw_q.size() < 2) push_raw(64, 0, 0, all_ports & ~32'd1, 1);
    @(posedge clk);
  end
  if (cycle - start >= 20000) tb_error("no multicast packet reached the copy unit");
  wait_cycles(2);
  reset_now("with copies in creation");

  // Walker releasing the cells of multicast packets whose last copy left
  set_mac_line_rates(1);
  start = cycle;
  while (!dut.u_bufmgr.irw_valid && cycle - start < 20000) begin
    if (raw_q.size() < 2) push_raw(rand_range(257, 2048), 1, 0, 32'h6, 2);
    @(posedge clk);
  end
  if (cycle - start >= 20000) tb_error("the walker released nothing");
  reset_now("with the walker busy");

  // XOFF of a lossless group behind a stalled MAC
  set_profile(1, 8, 80, 24, 12);
  set_mac_line_rates(1);
  mac_rate[egress] = 0;
  start = cycle;
  while (!xoff_tx[src*8+LOSSLESS_PRIO_A] && cycle - start < 20000) begin
    if (raw_q.size() < 2) push_raw(512, src, LOSSLESS_PRIO_A, 32'd1 << egress, LOSSLESS_PRIO_A);
    @(posedge clk);
  end
  if (cycle - start >= 20000) tb_error("XOFF was not asserted");
  wait_cycles(4);
  reset_now("with XOFF asserted");

  start_random_traffic(60);
  wait_drained(2000000);
  expect_idle_buffer("reset_classes");
endtask

// ============================================================================
// Credit overflow flag
// ============================================================================
// Extra credit pulses are forced on an idle port, which already holds every
// credit. The force changes at the falling edge, so the block and its checker
// sample the same value at the rising edge. A clearing write is swept across the end of the pulse train, and
// the flag must read set exactly when an overflow came in or after the
// access cycle of the write.
localparam bit [15:0] PLAN_CREDIT_OVERFLOW = 16'h004C;
localparam int OVF_PORT = 3;

bit     ovf_watch;
int     ovf_port;
longint ovf_last_event;
longint ovf_access;

always @(posedge clk) begin
  if (rst_n && ovf_watch) begin
    if (s_apb_psel && s_apb_penable && !s_apb_pready && s_apb_pwrite &&
        s_apb_paddr == PLAN_CREDIT_OVERFLOW)
      ovf_access = cycle;
    if (dut.u_csr.evt_credit_overflow[ovf_port]) ovf_last_event = cycle;
  end
end

task automatic test_credit_overflow();
  logic [31:0] value;
  int          met = 0;

  watchdog_limit = cycle + 200000;
  ovf_port       = OVF_PORT;
  ovf_watch      = 1;
  wait_cycles(50);

  // One extra pulse sets only the port's flag, and a write of 1 clears it
  @(negedge clk);
  force credit_return[OVF_PORT] = 1'b1;
  @(negedge clk);
  release credit_return[OVF_PORT];
  wait_cycles(10);
  u_apb.expect_read(PLAN_CREDIT_OVERFLOW, 32'd1 << ovf_port);
  u_apb.write(PLAN_CREDIT_OVERFLOW, 32'd1 << ovf_port);
  u_apb.expect_read(PLAN_CREDIT_OVERFLOW, 32'd0);

  // Clearing writes swept across the last pulse of a train
  for (int offset = -6; offset <= 6; offset++) begin
    bit expect_set;
    ovf_last_event = -1;
    ovf_access     = -1;
    fork
      begin
        @(negedge clk);
        force credit_return[OVF_PORT] = 1'b1;
        repeat (12) @(negedge clk);
        release credit_return[OVF_PORT];
      end
      begin
        wait_cycles(12 + offset);
        u_apb.write(PLAN_CREDIT_OVERFLOW, 32'd1 << ovf_port);
      end
    join
    wait_cycles(12);
    expect_set = ovf_last_event >= ovf_access;
    if (ovf_last_event == ovf_access) met++;
    u_apb.read(PLAN_CREDIT_OVERFLOW, value);
    $display(
        "credit_overflow: write at offset %0d, last overflow %0d cycles after its access, flag %0b",
        offset, ovf_last_event - ovf_access, value[ovf_port]);
    if (value != (expect_set ? (32'd1 << ovf_port) : 32'd0))
      tb_error($sformatf(
               "CREDIT_OVERFLOW %h with the last overflow %0d cycles after the clear",
               value,
               ovf_last_event - ovf_access
               ));
    u_apb.write(PLAN_CREDIT_OVERFLOW, 32'hFFFF_FFFF);
  end
  ovf_watch = 0;
  if (met == 0) tb_error("no clearing write met an overflow in its access cycle");

  // Traffic after the pulses still flows on the port
  push_raw(64, 0, 0, 32'd1 << ovf_port, 0);
  wait_drained(20000);
endtask

// ============================================================================
// Quanta applied while every backlogged queue is paused
// ============================================================================
// Queues 2 and 3 of one port share class group 1 and are both paused when
// the new quanta are applied. The port still counts as backlogged, so the
// copy waits for the group pointer to wrap, and after the pause the queues
// must share bytes 3 to 1 as the new quanta say.
task automatic test_apply_paused();
  int port = 16 % NUM_PORTS;
  int pair                  [] = '{2, 3};
  int quanta_old[], groups_old[], quanta_new[], groups_new[];
  int     first;
  longint bytes [2];
  real    ratio;

  watchdog_limit = cycle + 400000;
  fill_quanta(quanta_old, groups_old, '{9216, 9216, 9216, 9216}, '{9216, 9216});
  fill_quanta(quanta_new, groups_new, '{9216, 9216, 27648, 9216}, '{9216, 9216});
  program_quanta(port, quanta_old, groups_old);
  model.set_quanta(port, quanta_old, groups_old);

  set_mac_unlimited();
  sched_port = port;
  feed_queues(port, pair, SCHED_LEN);
  wait_fed(port, pair, 4);
  wait_cycles(1000);

  // Both priorities paused, then the apply
  pause_rx[port*8+model.cfg_prio_map[2]] <= 1'b1;
  pause_rx[port*8+model.cfg_prio_map[3]] <= 1'b1;
  wait_cycles(200);
  model.drr_check_enable = 0;
  write_shadow(port, quanta_new, groups_new);
  u_apb.write(REG_APPLY, 32'd1 << port);
  wait_cycles(300);
  pause_rx[port*8+model.cfg_prio_map[2]] <= 1'b0;
  pause_rx[port*8+model.cfg_prio_map[3]] <= 1'b0;

  // Shares after the first rounds under the new quanta
  wait_picks(40);
  first = sched_queue.size();
  wait_picks(400);
  for (int i = first; i < sched_queue.size(); i++)
    if (sched_queue[i] == 2) bytes[0] += sched_len[i];
    else if (sched_queue[i] == 3) bytes[1] += sched_len[i];
  ratio = real'(bytes[0]) / real'((bytes[1] > 0) ? bytes[1] : 1);
  $display("apply_paused: queue 2 sent %0d bytes and queue 3 %0d, ratio %.3f against 3", bytes[0],
           bytes[1], ratio);
  if (ratio < 2.7 || ratio > 3.3) tb_error($sformatf("byte ratio %.3f after the apply", ratio));

  feed_stop();
  sched_port = -1;
  wait_drained(400000);
endtask

// ============================================================================
// Storm while frames of the queue are still being granted
// ============================================================================
// Jumbo frames from eight ingress ports keep the grant sequencer busy for
// the paused queue, so the storm finds frames admitted before it and not yet
// appended. Their appends meet drop mode and are released as flush drops.
task automatic test_storm_in_grant();
  int            port = 7 % NUM_PORTS;
  int            queue_index = queue_of_prio(LOSSLESS_PRIO_A, 0);
  int            gq = port * QUEUES_PER_PORT + queue_index;
  int            storms;
  int            restores;
  int            appends = 0;
  longint        flushed;
  longint        drops_lo;
  longint        drops_hi;
  longint        start;
  logic   [31:0] drops_start;
  logic   [31:0] value;

  watchdog_limit = cycle + 400000;
  start_pfc_monitor();
  set_watchdog(4, 20, 1);
  set_mac_line_rates(1);
  u_apb.read(PLAN_Q_DROPS + 16'(gq * 4), drops_start);
  storms   = storm_events[gq];
  restores = restore_events[gq];
  flushed  = model.n_flushed;
  drops_lo = model.q_drops_lo[gq];
  drops_hi = model.q_drops_hi[gq];

  peer_pause(port, LOSSLESS_PRIO_A, -1);
  wait_cycles(4);
  start = cycle;
  while (storm_events[gq] == storms && cycle - start < 20000) begin
    if (raw_q.size() < 2)
      push_raw(9216, 1 + ($urandom % 8), LOSSLESS_PRIO_A, 32'd1 << port, queue_index);
    @(posedge clk);
  end
  if (storm_events[gq] == storms) tb_error("storm_in_grant: no storm");

  // Appends into drop mode from frames granted across the storm
  start = cycle;
  while (cycle - start < 200) begin
    if (dut.u_qmgr.s_app_valid && dut.u_qmgr.s_app_ready && int'(dut.u_qmgr.s_app_queue) == gq &&
        dut.u_qmgr.q_dropmode[gq])
      appends++;
    @(posedge clk);
  end
  $display("storm_in_grant: %0d appends into drop mode after the storm", appends);
  if (appends == 0) tb_error("storm_in_grant: no append met drop mode");

  peer_pause_stop(port, LOSSLESS_PRIO_A);
  wait_restore(gq, restores, 40000);
  if (restore_events[gq] == restores) tb_error("storm_in_grant: no restore");
  wait_drained(200000);

  // The model counts admission drops and flushed entries of the queue
  flushed = model.n_flushed - flushed;
  u_apb.read(PLAN_Q_DROPS + 16'(gq * 4), value);
  $display("storm_in_grant: Q_DROPS rose by %0d with %0d entries flushed, model %0d to %0d",
           value - drops_start, flushed, model.q_drops_lo[gq] - drops_lo,
           model.q_drops_hi[gq] - drops_hi);
  if (flushed == 0) tb_error("storm_in_grant: nothing was flushed");
  if (value - drops_start < model.q_drops_lo[gq] - drops_lo ||
      value - drops_start > model.q_drops_hi[gq] - drops_hi)
    tb_error($sformatf("storm_in_grant: Q_DROPS rose by %0d", value - drops_start));
  expect_storm_counts(gq);
  expect_idle_buffer("storm_in_grant");
endtask

// ============================================================================
// Flush of copies while other ports send the same packets
// ============================================================================
// Single-cell multicast packets wait on three ports. One port is paused
// until it storms, and the other two MACs start at the storm, so the walker
// reads and frees the flushed copies while rp_deq reads and frees their
// siblings.
task automatic test_flush_copies_busy();
  int            ports                                           [3];
  int            queue_index = queue_of_prio(LOSSLESS_PRIO_A, 0);
  int            gq;
  int            packets = 200;
  int            storms;
  int            restores;
  longint        drops_lo;
  longint        drops_hi;
  logic   [31:0] drops_start;
  logic   [31:0] value;
  bit     [31:0] dest;

  watchdog_limit = cycle + 400000;
  for (int i = 0; i < 3; i++) ports[i] = (4 + 3 * i) % NUM_PORTS;
  dest = (32'd1 << ports[0]) | (32'd1 << ports[1]) | (32'd1 << ports[2]);
  gq   = ports[0] * QUEUES_PER_PORT + queue_index;

  start_pfc_monitor();
  set_watchdog(1500, 20, 1);
  set_mac_line_rates(1);
  mac_rate[ports[1]] = 0;
  mac_rate[ports[2]] = 0;
  u_apb.read(PLAN_Q_DROPS + 16'(gq * 4), drops_start);
  drops_lo = model.q_drops_lo[gq];
  drops_hi = model.q_drops_hi[gq];
  storms   = storm_events[gq];
  restores = restore_events[gq];

  peer_pause(ports[0], LOSSLESS_PRIO_A, -1);
  wait_cycles(4);
  for (int i = 0; i < packets; i++) push_raw(64, 8 + (i % 8), LOSSLESS_PRIO_A, dest, queue_index);
  wait_requests_done(40000);
  wait_storm(gq, storms, 20000);
  if (storm_events[gq] == storms) tb_error("flush_copies_busy: no storm");
  set_mac_unlimited();

  peer_pause_stop(ports[0], LOSSLESS_PRIO_A);
  wait_restore(gq, restores, 40000);
  if (restore_events[gq] == restores) tb_error("flush_copies_busy: no restore");
  wait_drained(200000);

  u_apb.read(PLAN_Q_DROPS + 16'(gq * 4), value);
  $display("flush_copies_busy: Q_DROPS of the stormed queue rose by %0d, model %0d to %0d",
           value - drops_start, model.q_drops_lo[gq] - drops_lo, model.q_drops_hi[gq] - drops_hi);
  if (value - drops_start < model.q_drops_lo[gq] - drops_lo ||
      value - drops_start > model.q_drops_hi[gq] - drops_hi || value == drops_start)
    tb_error($sformatf("flush_copies_busy: Q_DROPS rose by %0d", value - drops_start));
  expect_storm_counts(gq);
  expect_idle_buffer("flush_copies_busy");
endtask

// ============================================================================
// Release behind a charge of its own group
// ============================================================================
// Two ingress groups alternate back to back, so the commit stage swaps groups
// in most cycles. The random gap after each pair shifts the releases against
// the commits. With a fixed gap the two stay in one phase, and no release
// lands behind its own group's charge while the other group commits next.
task automatic test_admit_release_behind();
  string  name = "admit_release_behind";
  longint start;
  longint admitted_before = model.n_admitted;
  longint packets_before = model.n_deq_pkts;
  longint drops_before = model.n_drops;
  longint behind;

  watchdog_limit = cycle + 400000;
  set_mac_unlimited();

  start = cycle;
  while (cycle - start < 8000) begin
    if (raw_q.size() < 2) begin
      push_raw(64, 3, 0, 32'd1 << 5, 0);
      push_raw(64, 6, 1, 32'd1 << 8, 1);
      wait_cycles($urandom % 4);
    end
    @(posedge clk);
  end
  wait_drained(200000);
  expect_idle_buffer(name);

  behind = rp_cover_pkg::hits.exists("cp_release_behind_charge") ?
      rp_cover_pkg::hits["cp_release_behind_charge"] : 0;
  $display("%s: %0d admitted, %0d dropped, %0d left, %0d releases behind their own charge", name,
           model.n_admitted - admitted_before, model.n_drops - drops_before,
           model.n_deq_pkts - packets_before, behind);
  if (model.n_admitted - admitted_before < 1000) tb_error("too few packets admitted");
  if (model.n_deq_pkts - packets_before != model.n_admitted - admitted_before)
    tb_error("not every admitted packet left on m_deq");
  if (behind == 0) tb_error("no release followed a charge of its own group");
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic plan_tests(input string name, output bit found);
  found = 1;
  case (name)
    "mc_single_threshold": test_mc_single_threshold();
    "counter_saturation":  test_counter_saturation();
    "admit_meet":          test_admit_meet();
    "wd_phase":            test_wd_phase();
    "wd_visit_pick":       test_wd_visit_pick();
    "calendar_rewrite":    test_calendar_rewrite();
    "reset_classes":       test_reset_classes();
    "credit_overflow":     test_credit_overflow();
    "apply_paused":        test_apply_paused();
    "storm_in_grant":      test_storm_in_grant();
    "flush_copies_busy":   test_flush_copies_busy();
    "release_behind":      test_admit_release_behind();
    default:               found = 0;
  endcase
endtask
