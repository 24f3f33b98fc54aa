// ============================================================================
// tb_mcast_tests.svh : multicast and copy-pool tests
// ============================================================================

// ============================================================================
// Registers
// ============================================================================
localparam bit [15:0] MC_WD_DETECT = 16'h001C;
localparam bit [15:0] MC_WD_RESTORE = 16'h0020;
localparam bit [15:0] MC_WD_TIMEBASE = 16'h0024;
localparam bit [15:0] MC_COPY_DROPS = 16'h0048;
localparam bit [15:0] MC_CAL_LEN = 16'h0034;
localparam bit [15:0] MC_CAL_SLOT = 16'h0200;
localparam bit [15:0] MC_Q_ALPHA = 16'h1400;
localparam bit [15:0] MC_Q_MARK = 16'h1800;
localparam bit [15:0] MC_Q_DROPS = 16'h2000;
localparam bit [15:0] MC_Q_MARKS = 16'h2400;
localparam bit [15:0] MC_Q_STORMS = 16'h2800;
localparam bit [15:0] MC_Q_RESTORES = 16'h2C00;
localparam int MC_FILL_POOL = 24576;

// ============================================================================
// Monitors
// ============================================================================

// XOFF of one port and priority
bit     mc_xoff_watch;
int     mc_xoff_bit;
longint mc_xoff_cycles;

always @(posedge clk) begin
  if (rst_n && mc_xoff_watch && xoff_tx[mc_xoff_bit]) mc_xoff_cycles++;
end

// Last cells of copies on one queue index, as packet and cycle
bit     mc_copy_watch;
int     mc_copy_queue;
int     mc_copy_ports;
int     mc_copy_ids   [$];
longint mc_copy_cycles[$];

always @(posedge clk) begin
  if (rst_n && mc_copy_watch && m_deq_valid && m_deq_ready && m_deq_last &&
      int'(m_deq_queue) == mc_copy_queue && int'(m_deq_port) < mc_copy_ports) begin
    mc_copy_ids.push_back(model.ptr_pkt[m_deq_cell]);
    mc_copy_cycles.push_back(cycle);
  end
end

// ============================================================================
// Helpers
// ============================================================================

// A random set of distinct destination ports
function automatic bit [31:0] mc_subset(int size);
  int        ports     [$];
  bit [31:0] dest = '0;
  for (int p = 0; p < NUM_PORTS; p++) ports.push_back(p);
  ports.shuffle();
  for (int i = 0; i < size && i < NUM_PORTS; i++) dest[ports[i]] = 1'b1;
  return dest;
endfunction

// Queue index whose priority is the given one
function automatic int mc_queue_of(int prio);
  for (int q = 0; q < QUEUES_PER_PORT; q++) if (model.cfg_prio_map[q] == prio) return q;
  return 0;
endfunction

// Keep at most two raw requests ahead of s_enq
task automatic mc_push(int len, int port, int prio, bit [31:0] dest, int queue_index);
  while (raw_q.size() >= 2) @(posedge clk);
  push_raw(len, port, prio, dest, queue_index);
endtask

task automatic mc_wait_stored(longint max_cycles);
  longint start = cycle;
  while ((raw_q.size() != 0 || s_enq_valid || model.pend.size() != 0 || model.granting != null) &&
         cycle - start < max_cycles)
    @(posedge clk);
  if (cycle - start >= max_cycles) tb_error("requests still wait for grants");
  wait_cycles(32);
endtask

function automatic void mc_stall(int port);
  mac_unlimited[port] = 0;
  mac_rate[port]      = 0;
endfunction

task automatic mc_set_alpha(int gq, int value);
  u_apb.write(MC_Q_ALPHA + 16'(gq * 4), value);
  model.cfg_q_alpha[gq] = value;
endtask

task automatic mc_set_mark(int gq, int cells);
  u_apb.write(MC_Q_MARK + 16'(gq * 4), cells);
  model.cfg_q_mark[gq] = cells;
endtask

task automatic mc_poll(input logic [15:0] addr, input int expected, input longint max_cycles,
                       output logic [31:0] value);
  longint start = cycle;
  do begin
    wait_cycles(20);
    u_apb.read(addr, value);
  end while (value != expected && cycle - start < max_cycles);
endtask

// XOFF of lossless priority 3 of each source against the model
task automatic mc_expect_xoff(string name, string phase, int sources[2]);
  foreach (sources[i]) begin
    xoff_state_e expected = model.xoff_expect(sources[i], 3);
    bit          seen = xoff_tx[sources[i]*8+3];
    int          free_copies = model.num_copies - model.copies_hi;
    $display("%s: %s, %0d free copies, port %0d XOFF %0b, model %s", name, phase, free_copies,
             sources[i], seen, expected.name());
    if (expected == XOFF_UNKNOWN || seen != (expected == XOFF_HIGH))
      tb_error($sformatf(
               "%s: port %0d priority 3 XOFF %0b %s, model %s",
               name,
               sources[i],
               seen,
               phase,
               expected.name()
               ));
  end
endtask

// FREE_CELLS against the cells the model still holds
task automatic mc_expect_free(string name, string phase);
  logic [31:0] value;
  u_apb.read(REG_FREE_CELLS, value);
  $display("%s: %s, FREE_CELLS %0d, model holds %0d cells", name, phase, value, model.in_use);
  if (value != NUM_CELLS - model.in_use)
    tb_error($sformatf(
             "%s: FREE_CELLS %0d %s, expected %0d", name, value, phase, NUM_CELLS - model.in_use));
endtask

// Event counters against the bounds of the model
task automatic mc_check_counters(string name);
  logic   [31:0] value;
  longint        drops = 0;
  longint        marks = 0;

  model.settle_maybes();
  for (int gq = 0; gq < NUM_QUEUES; gq++) begin
    u_apb.read(MC_Q_DROPS + 16'(gq * 4), value);
    drops += value;
    if (value < model.q_drops_lo[gq] || value > model.q_drops_hi[gq])
      tb_error($sformatf(
               "%s: Q_DROPS[%0d] %0d, expected %0d to %0d",
               name,
               gq,
               value,
               model.q_drops_lo[gq],
               model.q_drops_hi[gq]
               ));
    u_apb.read(MC_Q_MARKS + 16'(gq * 4), value);
    marks += value;
    if (value != model.q_marks_seen[gq])
      tb_error($sformatf(
               "%s: Q_MARKS[%0d] %0d, %0d marked on m_deq", name, gq, value, model.q_marks_seen[gq]
               ));
  end
  $display("%s: Q_DROPS total %0d, Q_MARKS total %0d", name, drops, marks);

  u_apb.read(MC_COPY_DROPS, value);
  $display("%s: COPY_DROPS %0d, expected %0d to %0d", name, value, model.copy_drops_lo,
           model.copy_drops_hi);
  if (value < model.copy_drops_lo || value > model.copy_drops_hi)
    tb_error($sformatf("%s: COPY_DROPS %0d out of bounds", name, value));
  u_apb.read(REG_LOSSLESS_DROPS, value);
  $display("%s: LOSSLESS_DROPS %0d, expected %0d to %0d", name, value, model.lossless_drops_lo,
           model.lossless_drops_hi);
  if (value < model.lossless_drops_lo || value > model.lossless_drops_hi)
    tb_error($sformatf("%s: LOSSLESS_DROPS %0d out of bounds", name, value));
endtask

// Fill every cell with unicast held by stalled MACs. The model flags a
// pointer granted while referenced, so a pointer that sits twice on the free
// list fails here, and a lost pointer keeps the buffer from filling.
task automatic mc_fill_buffer(string name);
  int            shared_default = model.cfg_shared_size;
  int            targets = (NUM_PORTS < 4) ? NUM_PORTS : 4;
  int            sources = (NUM_PORTS < 8) ? NUM_PORTS : 8;
  longint        start;
  longint        grants;
  logic   [31:0] value;

  set_shared_size(MC_FILL_POOL);
  for (int p = 0; p < targets; p++) mc_stall(p);
  for (int p = 0; p < sources; p++) begin
    gen_on[p]        = 1;
    gen_rate[p]      = -1;
    gen_len_mode[p]  = LEN_RANDOM;
    gen_len_max[p]   = 1600;
    gen_prio[p]      = 0;
    gen_random_pq[p] = 0;
    gen_dest_mode[p] = DEST_FIXED;
    gen_dest[p]      = p % targets;
    gen_queue[p]     = p % 2;
    gen_limit[p]     = -1;
  end
  start = cycle;
  while (model.in_use < NUM_CELLS && cycle - start < 400000) @(posedge clk);

  grants = n_grant_hs - drop_beats;
  wait_cycles(300);
  u_apb.read(REG_FREE_CELLS, value);
  grants = n_grant_hs - drop_beats - grants;
  $display("%s: fill check, %0d cells held, FREE_CELLS %0d, %0d grants in 300 cycles", name,
           model.in_use, value, grants);
  if (model.in_use != NUM_CELLS) tb_error($sformatf("%s: the buffer did not fill", name));
  if (value != 0) tb_error($sformatf("%s: FREE_CELLS %0d with the buffer full", name, value));
  if (grants != 0) tb_error($sformatf("%s: grants from an empty free list", name));

  stop_generators();
  set_mac_unlimited();
  wait_drained(400000);
  set_shared_size(shared_default);
  expect_idle_buffer(name);
endtask

// ============================================================================
// Every subset size with unicast, drops and marks
// ============================================================================
task automatic test_mc_subsets(int per_size);
  string  name = "mc_subsets";
  int     stalled                     [$];
  int     lossless_q = mc_queue_of(3);
  longint partial_before;

  watchdog_limit = cycle + 3000000;

  // Queue 1 of every fourth port drops at a low alpha behind a stalled MAC,
  // and queue 2 of every port marks above a few cells
  set_shared_size(1536);
  for (int p = 0; p < NUM_PORTS; p++) begin
    mc_set_mark(p * QUEUES_PER_PORT + 2, 6);
    if (p % 4 == 3) begin
      mc_set_alpha(p * QUEUES_PER_PORT + 1, 0);
      stalled.push_back(p);
    end
  end
  set_mac_line_rates(2);
  foreach (stalled[i]) mc_stall(stalled[i]);

  for (int round = 0; round < per_size; round++) begin
    for (int size = 1; size <= NUM_PORTS; size++) begin
      int queue_index = size % 3;
      int prio = $urandom % 3;
      if ($urandom % 8 == 0) begin
        queue_index = lossless_q;
        prio = 3;
      end
      mc_push(random_len(2000), $urandom % NUM_PORTS, prio, mc_subset(size), queue_index);
      mc_push(random_len(1600), $urandom % NUM_PORTS, $urandom % 3, 32'd1 << ($urandom % NUM_PORTS),
              $urandom % 3);
    end
  end
  mc_wait_stored(200000);
  partial_before = model.n_partial;
  $display("%s: %0d multicast packets, %0d partly admitted, %0d undecided at admission", name,
           model.n_multicast, model.n_partial, model.n_maybe);

  set_mac_line_rates(2);
  wait_drained(2000000);
  mc_check_counters(name);
  expect_idle_buffer(name);
  if (model.n_multicast == 0) tb_error("no multicast packet was admitted");
  if (partial_before == 0) tb_error("no packet was admitted to part of its destinations");
  if (model.n_marks == 0) tb_error("no packet was marked");
endtask

// ============================================================================
// Flush of a stormed queue whose copies other ports still hold
// ============================================================================
task automatic test_mc_flush_shared();
  string name = "mc_flush_shared";
  int flushed_port = 2;
  int holders[2] = '{5, 9};
  int queue_index = mc_queue_of(3);
  int gq = flushed_port * QUEUES_PER_PORT + queue_index;
  int pause_bit = flushed_port * 8 + 3;
  bit [31:0] dest = (32'd1 << flushed_port) | (32'd1 << holders[0]) | (32'd1 << holders[1]);
  int flushed = 0;
  longint storm_cycle;
  logic [31:0] value;

  watchdog_limit = cycle + 1500000;
  start_pfc_monitor();

  // Copies held on the paused port and behind two stalled MACs
  set_mac_unlimited();
  foreach (holders[i]) mc_stall(holders[i]);
  pause_rx[pause_bit] <= 1'b1;
  wait_cycles(4);
  for (int i = 0; i < 40; i++) mc_push(rand_range(1, 1200), 10 + i % 6, 3, dest, queue_index);
  mc_wait_stored(100000);
  if (model.queues[gq].size() != 40)
    tb_error($sformatf("%0d of 40 copies queued on the paused port", model.queues[gq].size()));
  mc_expect_free(name, "before the storm");

  // Unicast churn on other ports takes any cell freed too early
  for (int p = 12; p < 16; p++) begin
    gen_on[p]        = 1;
    gen_rate[p]      = line_rate(p);
    gen_len_mode[p]  = LEN_RANDOM;
    gen_len_max[p]   = 600;
    gen_dest_mode[p] = DEST_SAME;
    gen_queue[p]     = 0;
  end

  // Storm after a short detection time
  flushed = model.n_flushed;
  u_apb.write(MC_WD_TIMEBASE, 16);
  u_apb.write(MC_WD_RESTORE, 16);
  u_apb.write(MC_WD_DETECT, 4);
  mc_poll(MC_Q_STORMS + 16'(gq * 4), 1, 50000, value);
  storm_cycle = cycle;
  $display("%s: Q_STORMS %0d by cycle %0d", name, value, storm_cycle);
  if (value != 1) tb_error($sformatf("%s: Q_STORMS %0d, expected 1", name, value));

  // Restore once the pause is gone. Entries that the storm may have found
  // picked are settled as flushed a while after the restore.
  wait_cycles(2000);
  pause_rx[pause_bit] <= 1'b0;
  mc_poll(MC_Q_RESTORES + 16'(gq * 4), 1, 50000, value);
  if (value != 1) tb_error($sformatf("%s: Q_RESTORES %0d, expected 1", name, value));
  wait_cycles(RESTORE_SETTLE + 500);
  stop_generators();
  wait_cycles(3000);
  flushed = model.n_flushed - flushed;
  mc_expect_free(name, "after the flush");

  // Each holder leaves in turn
  mac_unlimited[holders[0]] = 1;
  wait_cycles(4000);
  mc_expect_free(name, "with one holder left");
  mac_unlimited[holders[1]] = 1;
  wait_drained(200000);
  expect_idle_buffer(name);
  $display("%s: %0d copies flushed", name, flushed);
  if (flushed != 40) tb_error($sformatf("%s: %0d copies flushed, expected 40", name, flushed));

  u_apb.write(MC_WD_DETECT, 100);
  u_apb.write(MC_WD_RESTORE, 200);
  u_apb.write(MC_WD_TIMEBASE, 384);
  mc_fill_buffer(name);
endtask

// ============================================================================
// Copies of single-cell packets released on consecutive cycles
// ============================================================================
task automatic test_mc_release_burst();
  string                   name = "mc_release_burst";
  int                      fanout = (NUM_PORTS > 17) ? 17 : NUM_PORTS - 1;
  int                      source = NUM_PORTS - 1;
  int                      packets = 24;
  bit    [           31:0] dest = (32'd1 << fanout) - 1;
  int                      run = 1;
  int                      best_run = 1;
  int                      adjacent = 0;
  int                      departures                                     [int];
  logic  [NUM_PORTS*8-1:0] held = '0;

  watchdog_limit = cycle + 1000000;

  // One calendar slot per port in port order, so the first copies of every
  // port are picked on consecutive cycles
  u_apb.write(MC_CAL_LEN, NUM_PORTS);
  for (int p = 0; p < NUM_PORTS; p++) u_apb.write(MC_CAL_SLOT + 16'(p * 4), p);

  // Held by pause on priority 0, then all released in one cycle. The mask is
  // built by shifts and goes in one write, because bit-select writes to one
  // vector in a loop did not all land under Verilator.
  set_mac_unlimited();
  for (int p = 0; p < fanout; p++) held = held | ((NUM_PORTS * 8)'(1) << (p * 8));
  pause_rx <= pause_rx | held;
  wait_cycles(4);
  for (int i = 0; i < packets; i++) mc_push(rand_range(1, 256), source, 0, dest, 0);
  mc_wait_stored(100000);
  for (int p = 0; p < fanout; p++)
    if (model.queues[p*QUEUES_PER_PORT].size() != packets)
      tb_error(
          $sformatf(
          "port %0d holds %0d of %0d copies", p, model.queues[p*QUEUES_PER_PORT].size(), packets));

  // Single-cell unicast on the source port reuses freed cells at once
  gen_on[source]        = 1;
  gen_rate[source]      = -1;
  gen_len[source]       = 64;
  gen_dest_mode[source] = DEST_SAME;
  gen_queue[source]     = 1;
  gen_prio[source]      = 1;
  wait_cycles(200);

  mc_copy_ids.delete();
  mc_copy_cycles.delete();
  mc_copy_queue = 0;
  mc_copy_ports = fanout;
  mc_copy_watch = 1;
  pause_rx <= pause_rx & ~held;
  wait_cycles(2000);
  mc_copy_watch = 0;
  stop_generators();
  wait_drained(200000);

  for (int i = 0; i < mc_copy_ids.size(); i++) begin
    departures[mc_copy_ids[i]]++;
    if (i > 0 && mc_copy_ids[i] == mc_copy_ids[i-1] && mc_copy_cycles[i] == mc_copy_cycles[i-1] + 1)
    begin
      run++;
      adjacent++;
    end else begin
      run = 1;
    end
    if (run > best_run) best_run = run;
  end
  $display("%s: %0d copies of %0d packets left, %0d on the cycle after a copy of the same packet",
           name, mc_copy_ids.size(), departures.num(), adjacent);
  $display("%s: longest run of one packet's copies on consecutive cycles %0d", name, best_run);
  if (mc_copy_ids.size() != packets * fanout)
    tb_error($sformatf("%0d copies left, expected %0d", mc_copy_ids.size(), packets * fanout));
  if (best_run < fanout)
    tb_error($sformatf("no packet had all %0d copies finish on consecutive cycles", fanout));
  expect_idle_buffer(name);
  mc_fill_buffer(name);
endtask

// ============================================================================
// Empty free list met by copy releases and waiting grants
// ============================================================================
task automatic test_mc_empty_freelist();
  string         name = "mc_empty_freelist";
  int            targets = (NUM_PORTS < 4) ? NUM_PORTS : 4;
  int            shared_default = model.cfg_shared_size;
  longint        start;
  longint        grants;
  logic   [31:0] value;

  watchdog_limit = cycle + 1500000;

  // Half the buffer in copies, the rest in unicast, all behind stalled MACs
  set_shared_size(MC_FILL_POOL);
  set_mac_line_rates(1);
  for (int p = 0; p < targets; p++) mc_stall(p);
  start = cycle;
  while (model.in_use < NUM_CELLS / 2 && cycle - start < 200000) begin
    bit [31:0] dest = '0;
    while ($countones(dest) < 2) dest = 32'($urandom) & ((32'd1 << targets) - 1);
    mc_push(rand_range(2000, 9216), $urandom % NUM_PORTS, 0, dest, $urandom % 2);
  end
  for (int p = 0; p < 8 && p < NUM_PORTS; p++) begin
    gen_on[p]        = 1;
    gen_rate[p]      = -1;
    gen_len_mode[p]  = LEN_RANDOM;
    gen_len_max[p]   = 1600;
    gen_dest_mode[p] = DEST_FIXED;
    gen_dest[p]      = p % targets;
    gen_queue[p]     = p % 2;
  end
  while (model.in_use < NUM_CELLS && cycle - start < 400000) @(posedge clk);
  grants = n_grant_hs - drop_beats;
  wait_cycles(300);
  u_apb.read(REG_FREE_CELLS, value);
  grants = n_grant_hs - drop_beats - grants;
  $display("%s: %0d cells held in %0d copies, FREE_CELLS %0d, %0d grants in 300 cycles", name,
           model.in_use, model.copies_hi, value, grants);
  if (model.in_use != NUM_CELLS) tb_error("the buffer did not fill");
  if (value != 0) tb_error($sformatf("FREE_CELLS %0d with the buffer full", value));
  if (grants != 0) tb_error("cells granted from an empty free list");
  if (model.pend.size() == 0 && model.granting == null) tb_error("no request waits for a grant");

  // One port at a time, so the last copy of a packet leaves while grants wait
  reuse_watch = 1;
  for (int p = 0; p < targets; p++) begin
    mac_rate[p] = line_rate(p);
    wait_cycles(3000);
  end
  reuse_watch = 0;
  $display("%s: %0d freed pointers granted again, %0d in the next cycle, earliest after %0d", name,
           reuse_grants, reuse_next_cycle, reuse_gap_min);
  if (reuse_grants == 0) tb_error("no freed pointer was granted again");
  if (reuse_gap_min < 1) tb_error("a pointer was granted in the cycle of its release");

  stop_generators();
  set_mac_unlimited();
  wait_drained(400000);
  set_shared_size(shared_default);
  expect_idle_buffer(name);
  mc_fill_buffer(name);
endtask

// ============================================================================
// Copy pool exhaustion
// ============================================================================
task automatic test_mc_copy_lossy();
  string        name = "mc_copy_lossy";
  int           fanout = NUM_PORTS - 1;
  int           source = NUM_PORTS - 1;
  bit    [31:0] dest = (32'd1 << fanout) - 1;
  logic  [31:0] value;

  watchdog_limit = cycle + 2000000;

  set_mac_unlimited();
  for (int p = 0; p < fanout; p++) mc_stall(p);
  mc_xoff_bit    = source * 8;
  mc_xoff_cycles = 0;
  mc_xoff_watch  = 1;

  // Past the pool at full fanout, then smaller fanouts near the reserve
  for (int i = 0; i < model.num_copies / fanout + 40; i++)
    mc_push(rand_range(1, 256), source, 0, dest, 0);
  for (int k = fanout; k >= 2; k--) mc_push(64, source, 0, (32'd1 << k) - 1, 0);
  mc_wait_stored(400000);
  u_apb.read(MC_COPY_DROPS, value);
  $display("%s: %0d copies held, COPY_DROPS %0d, XOFF high for %0d cycles", name, model.copies_hi,
           value, mc_xoff_cycles);
  if (value == 0) tb_error("no copy-pool drop");
  if (mc_xoff_cycles != 0) tb_error("a lossy group asserted XOFF");
  mc_xoff_watch = 0;

  set_mac_unlimited();
  wait_drained(400000);
  mc_check_counters(name);
  if (xoff_tx != '0) tb_error("XOFF still asserted after the drain");
  expect_idle_buffer(name);
endtask

task automatic test_mc_copy_lossless();
  string              name = "mc_copy_lossless";
  int                 fanout = NUM_PORTS - 2;
  int                 sources                      [2] = '{NUM_PORTS - 1, NUM_PORTS - 2};
  int                 queue_index = mc_queue_of(3);
  bit          [31:0] dest = (32'd1 << fanout) - 1;
  int                 sent = 0;
  int                 turn = 0;
  longint             quiet = 0;
  logic        [31:0] lossless_drops;
  logic        [31:0] copy_drops;
  xoff_state_e        expected;

  watchdog_limit = cycle + 2000000;

  set_mac_unlimited();
  for (int p = 0; p < fanout; p++) mc_stall(p);

  // Senders that honour XOFF, until both have been held for a while
  while (quiet < 2000 && sent < 2 * model.num_copies / fanout) begin
    int source = sources[turn];
    turn = 1 - turn;
    if (xoff_tx[source*8+3]) begin
      quiet++;
      @(posedge clk);
      continue;
    end
    quiet = 0;
    mc_push(rand_range(1, 256), source, 3, dest, queue_index);
    sent++;
    wait_cycles(2);
  end
  mc_wait_stored(100000);
  u_apb.read(REG_LOSSLESS_DROPS, lossless_drops);
  u_apb.read(MC_COPY_DROPS, copy_drops);
  $display("%s: %0d packets sent, %0d copies held, XOFF %b, LOSSLESS_DROPS %0d, COPY_DROPS %0d",
           name, sent, model.copies_hi, {xoff_tx[sources[0]*8+3], xoff_tx[sources[1]*8+3]},
           lossless_drops, copy_drops);
  if (lossless_drops != 0) tb_error("lossless drops while the senders honoured XOFF");
  if (copy_drops != 0) tb_error("copy-pool drops of lossless packets");
  mc_expect_xoff(name, "with the senders held", sources);

  // A sender that ignores XOFF runs the reserve dry
  for (int i = 0; i < 30; i++) mc_push(rand_range(1, 256), sources[0], 3, dest, queue_index);
  mc_wait_stored(100000);
  u_apb.read(REG_LOSSLESS_DROPS, lossless_drops);
  $display("%s: LOSSLESS_DROPS %0d after 30 packets past XOFF", name, lossless_drops);
  if (lossless_drops == 0) tb_error("no lossless drop with the copy pool exhausted");

  // Ports drain one at a time, so the free copies pass the XON level in steps
  for (int p = 0; p < fanout; p++) begin
    longint start = cycle;
    mac_unlimited[p] = 1;
    while ((model.queues[p*QUEUES_PER_PORT+queue_index].size() != 0 || model.port_cur[p] != null) &&
           cycle - start < 100000)
    @(posedge clk);
    wait_cycles(200);
    mc_expect_xoff(name, $sformatf("with %0d ports drained", p + 1), sources);
  end

  set_mac_unlimited();
  wait_drained(400000);
  mc_check_counters(name);
  if (xoff_tx != '0) tb_error("XOFF still asserted after the drain");
  expect_idle_buffer(name);
endtask

// ============================================================================
// Random multicast mix
// ============================================================================
task automatic test_mc_random(int packets);
  grant_bp = 20;
  deq_bp   = 20;
  set_mac_line_rates(4);

  // Marks and tighter thresholds on some queues
  for (int gq = 0; gq < NUM_QUEUES; gq++) begin
    if ($urandom % 3 == 0) mc_set_mark(gq, rand_range(4, 200));
    if ($urandom % 4 == 0) mc_set_alpha(gq, $urandom % 8);
  end

  for (int i = 0; i < packets; i++) begin
    int        kind = $urandom % 10;
    bit [31:0] dest;
    if (kind < 3) dest = 32'd1 << ($urandom % NUM_PORTS);
    else if (kind < 9) dest = mc_subset(rand_range(2, NUM_PORTS));
    else dest = 32'($urandom);
    mc_push(random_len(9216), $urandom % NUM_PORTS, $urandom % 8, dest, $urandom % QUEUES_PER_PORT);
    if ($urandom % 32 == 0) wait_cycles(rand_range(1, 400));
  end
  wait_drained(3000000);
  mc_check_counters("mc_random");
  expect_idle_buffer("mc_random");
  if (model.n_multicast == 0) tb_error("no multicast packet was admitted");
endtask

// ============================================================================
// Copy rate with a packet always waiting
// ============================================================================

// Appends and waiting packets at the copy unit
bit     mc_rate_watch;
longint mc_rate_cycles;
longint mc_rate_appends;
longint mc_rate_held;
longint mc_rate_empty;
longint mc_rate_starts;

always @(posedge clk) begin
  if (rst_n && mc_rate_watch) begin
    mc_rate_cycles++;
    if (dut.app_valid && dut.app_ready) mc_rate_appends++;
    if (dut.app_valid && !dut.app_ready) mc_rate_held++;
    if (!dut.pkt_valid) mc_rate_empty++;
    if (m_deq_valid && m_deq_ready && m_deq_first) mc_rate_starts++;
  end
end

task automatic test_mc_copy_rate();
  string  name = "mc_copy_rate";
  int     fanout_max = (NUM_PORTS > 17) ? 17 : NUM_PORTS - 1;
  int     fanout_min = (fanout_max > 8) ? 8 : 2;
  int     packets = 240;
  int     window = 1200;
  int     copies = 0;
  longint start;
  real    rate;

  watchdog_limit = cycle + 1000000;
  set_mac_unlimited();

  mc_rate_cycles  = 0;
  mc_rate_appends = 0;
  mc_rate_held    = 0;
  mc_rate_empty   = 0;
  mc_rate_starts  = 0;

  fork
    begin
      for (int i = 0; i < packets; i++) begin
        bit [31:0] dest = mc_subset(rand_range(fanout_min, fanout_max));
        copies += $countones(dest);
        mc_push(rand_range(1, 256), $urandom % NUM_PORTS, 0, dest, 0);
      end
    end
    begin
      // Window opens once the completed-packet channel has backed up
      start = cycle;
      while (!dut.pkt_valid && cycle - start < 10000) @(posedge clk);
      wait_cycles(100);
      mc_rate_watch = 1;
      wait_cycles(window);
      mc_rate_watch = 0;
    end
  join

  wait_drained(400000);
  rate = real'(mc_rate_appends) / real'(mc_rate_cycles);
  $display("%s: %0d packets, %0d copies requested", name, packets, copies);
  $display("%s: window %0d cycles, %0d appends, %.3f copies per cycle", name, mc_rate_cycles,
           mc_rate_appends, rate);
  $display("%s: append held %0d cycles, no packet waiting %0d cycles, %.3f m_deq packets per cycle",
           name, mc_rate_held, mc_rate_empty, real'(mc_rate_starts) / real'(mc_rate_cycles));
  if (mc_rate_cycles != window) tb_error($sformatf("window of %0d cycles", mc_rate_cycles));
  if (mc_rate_empty != 0)
    tb_error($sformatf("no packet waited at the copy unit in %0d window cycles", mc_rate_empty));
  if (rate < 0.95) tb_error($sformatf("%.3f copies per cycle, expected at least 0.95", rate));
  mc_check_counters(name);
  expect_idle_buffer(name);
endtask

// ============================================================================
// One admitted destination is unicast
// ============================================================================

// m_deq cells of one port
bit     mc_port_watch;
int     mc_port;
longint mc_port_cells;

always @(posedge clk) begin
  if (rst_n && mc_port_watch && m_deq_valid && m_deq_ready && int'(m_deq_port) == mc_port)
    mc_port_cells++;
end

task automatic test_mc_single_dest();
  string        name = "mc_single_dest";
  int           fanout = NUM_PORTS - 1;
  int           source = NUM_PORTS - 1;
  int           target = 0;
  bit    [31:0] beyond = ~((32'd1 << NUM_PORTS) - 1);
  bit    [31:0] dest = (32'd1 << fanout) - 1;
  int           filler = (model.num_copies - model.cfg_copy_reserve - 1) / fanout;
  int           singles = 40;
  int           pairs = 3;
  int           free_copies;
  int           expected_drops = 0;
  int           shared_default = model.cfg_shared_size;
  int           packet_cells = 36;
  int           free_before;
  int           held;
  int           last;
  int           steps = 0;
  logic  [31:0] drops_before;
  logic  [31:0] value;

  watchdog_limit = cycle + 2000000;
  if (NUM_PORTS >= 32) tb_error("no destination bit above NUM_PORTS");

  // Loose thresholds so that only the copy pool can drop
  set_shared_size(MC_FILL_POOL);
  for (int p = 0; p < NUM_PORTS; p++) mc_set_alpha(p * QUEUES_PER_PORT, 7);
  set_mac_unlimited();
  for (int p = 0; p < fanout; p++) mc_stall(p);
  u_apb.read(MC_COPY_DROPS, drops_before);

  // Copy pool filled to a few entries above the reserve by held copies.
  // The MACs take the copies of their credits first, so the fill is topped
  // up from the model count once those have left.
  for (int i = 0; i < filler; i++) mc_push(64, source, 0, dest, 0);
  mc_wait_stored(200000);
  wait_cycles(500);
  if (model.copies_lo != model.copies_hi) tb_error("model copy count undecided");
  free_copies = model.num_copies - model.copies_hi;
  while (free_copies > model.cfg_copy_reserve + 3) begin
    int k = free_copies - model.cfg_copy_reserve - 3;
    if (k > fanout) k = fanout;
    if (k < 2) k = 2;
    mc_push(64, source, 0, (32'd1 << k) - 1, 0);
    free_copies -= k;
  end
  mc_wait_stored(200000);
  if (model.num_copies - model.copies_hi != free_copies)
    tb_error($sformatf(
             "model holds %0d copies, expected %0d", model.copies_hi, model.num_copies - free_copies
             ));

  // Single destinations with ignored bits, then lossy pairs at the reserve.
  // A copy entry taken by any single would push the pairs into the reserve.
  for (int i = 0; i < singles; i++) mc_push(64, source, 0, beyond | (32'd1 << (i % fanout)), 0);
  for (int i = 0; i < pairs; i++) begin
    mc_push(64, source, 0, 32'd3, 0);
    if (free_copies - 2 > model.cfg_copy_reserve) free_copies -= 2;
    else expected_drops++;
  end
  mc_wait_stored(200000);

  u_apb.read(MC_COPY_DROPS, value);
  value -= drops_before;
  $display("%s: %0d singles, %0d pairs, %0d copies held, COPY_DROPS %0d, expected %0d", name,
           singles, pairs, model.copies_hi, value, expected_drops);
  if (value != expected_drops)
    tb_error($sformatf("COPY_DROPS rose by %0d, expected %0d", value, expected_drops));
  if (model.copies_hi != model.num_copies - free_copies)
    tb_error($sformatf(
             "model holds %0d copies, expected %0d", model.copies_hi, model.num_copies - free_copies
             ));
  mc_expect_free(name, "with the copies held");

  set_mac_unlimited();
  wait_drained(400000);
  mc_check_counters(name);
  expect_idle_buffer(name);

  // Two long packets with ignored bits leave at line rate. Sampled every 100
  // cycles, cells freed one by one show many levels, while cells freed by
  // the walker after the last one would show one or two.
  mc_stall(target);
  mc_push(256 * packet_cells, source, 0, beyond | (32'd1 << target), 0);
  mc_push(256 * packet_cells, source, 0, beyond | (32'd1 << target), 0);
  mc_wait_stored(100000);
  mc_expect_free(name, "with two packets held");
  u_apb.read(REG_FREE_CELLS, value);
  free_before      = value;
  last             = value;
  held             = NUM_CELLS - free_before;

  mc_port          = target;
  mc_port_cells    = 0;
  mc_port_watch    = 1;
  mac_rate[target] = line_rate(target);
  while (mc_port_cells < held - 2 && model.in_use > 0) begin
    wait_cycles(100);
    u_apb.read(REG_FREE_CELLS, value);
    if (value > last && value < free_before + held) steps++;
    if (value < last) tb_error($sformatf("FREE_CELLS fell from %0d to %0d", last, value));
    if (value + 2 < NUM_CELLS - model.in_use || value > NUM_CELLS - model.in_use + 2)
      tb_error($sformatf("FREE_CELLS %0d, model %0d", value, NUM_CELLS - model.in_use));
    last = value;
  end
  mc_port_watch = 0;
  $display("%s: FREE_CELLS rose in %0d steps while %0d cells left", name, steps, mc_port_cells);
  if (held < packet_cells) tb_error($sformatf("only %0d cells held before the MAC ran", held));
  if (steps < held / 2) tb_error($sformatf("FREE_CELLS rose in only %0d steps", steps));

  set_mac_unlimited();
  wait_drained(200000);
  set_shared_size(shared_default);
  expect_idle_buffer(name);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic mcast_tests(input string name, output bit found);
  found = 1;
  case (name)
    "mc_subsets":        test_mc_subsets(288 / NUM_PORTS);
    "mc_flush_shared":   test_mc_flush_shared();
    "mc_release_burst":  test_mc_release_burst();
    "mc_empty_freelist": test_mc_empty_freelist();
    "mc_copy_lossy":     test_mc_copy_lossy();
    "mc_copy_lossless":  test_mc_copy_lossless();
    "mc_random":         test_mc_random(1500);
    "mc_copy_rate":      test_mc_copy_rate();
    "mc_single_dest":    test_mc_single_dest();
    default:             found = 0;
  endcase
endtask
