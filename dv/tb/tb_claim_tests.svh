// ============================================================================
// tb_claim_tests.svh : calendar loads against held claims
// ============================================================================

// ============================================================================
// Settings
// ============================================================================
localparam int CLAIM_CAL_SLOTS = 64;
localparam int CLAIM_IDLE_PATH = 9;
localparam int CLAIM_COPY_READ = 3;
localparam int CLAIM_PER_PORT = 16;
localparam int CLAIM_HOLDERS = (NUM_PORTS - 1 < 4) ? NUM_PORTS - 1 : 4;
localparam int CLAIM_KEEP = 8;
localparam int CLAIM_BUILD = 400;
localparam int CLAIM_PROBE_LIMIT = 3000;
localparam int CLAIM_PROBES = 3;

// ============================================================================
// Service bounds of a calendar
// ============================================================================
// Largest distance between two slots of one port, the wrap included, over the
// ports that hold a slot
function automatic int claim_gap(int slots[]);
  int first[NUM_PORTS];
  int last[NUM_PORTS];
  bit held[NUM_PORTS];
  int gap = 0;
  foreach (slots[s]) begin
    int p = slots[s];
    if (p < 0 || p >= NUM_PORTS) continue;
    if (held[p] && s - last[p] > gap) gap = s - last[p];
    if (!held[p]) first[p] = s;
    held[p] = 1;
    last[p] = s;
  end
  for (int p = 0; p < NUM_PORTS; p++)
  if (held[p] && first[p] + slots.size() - last[p] > gap) gap = first[p] + slots.size() - last[p];
  return gap;
endfunction

// B0, for a wait that starts with the calendar
function automatic int claim_bound_load(int slots[]);
  return CLAIM_IDLE_PATH + CLAIM_COPY_READ + (claim_gap(slots) - 1) + (NUM_PORTS - 1);
endfunction

// B, with the claims that other ports can hold when the wait starts
function automatic int claim_bound(int slots[]);
  return claim_bound_load(slots) + CLAIM_PER_PORT * CLAIM_HOLDERS;
endfunction

// ============================================================================
// Calendar registers as written on the bus
// ============================================================================
int claim_regs     [CLAIM_CAL_SLOTS];
int claim_regs_len;

task automatic claim_read_calendar();
  logic [31:0] value;
  u_apb.read(REG_CAL_LEN, value);
  claim_regs_len = int'(value);
  for (int s = 0; s < CLAIM_CAL_SLOTS; s++) begin
    u_apb.read(REG_CAL_SLOT + 16'(s * 4), value);
    claim_regs[s] = int'(value);
  end
endtask

function automatic void claim_bus_write();
  int offset = int'(s_apb_paddr) & ~3;
  if (offset == int'(REG_CAL_LEN)) claim_regs_len = int'(s_apb_pwdata[6:0]);
  else if (offset >= int'(REG_CAL_SLOT) && offset < int'(REG_CAL_SLOT) + 4 * CLAIM_CAL_SLOTS)
    claim_regs[(offset-int'(REG_CAL_SLOT))/4] = int'(s_apb_pwdata) & ((1 << PORT_W) - 1);
endfunction

// ============================================================================
// Service wait monitor
// ============================================================================
// A wait is counted as section 12.5 of the specification defines it, on the
// calendar in force, and ends at any cycle that fails a condition. Sampled
// on the falling edge, where the model holds the packets whose last grant
// came in an earlier cycle. The search reads a new calendar from the second
// cycle after its strobe, so the strobe cycle and the next count no wait. A
// wait counted from that second cycle, whose conditions held in the two
// cycles before, is held to B0 until it ends. Every other wait is held to B.
localparam int KIND_ANY = 0;
localparam int KIND_LOAD = 1;

bit claim_watch;
int force_slots      [];
int force_bound;
int force_bound_load;
bit force_slotted    [NUM_PORTS ];
int force_age;
int force_loads;
bit wait_void;
int wait_credits     [NUM_PORTS ];
int wait_count       [NUM_QUEUES];
int wait_bound       [NUM_QUEUES];
bit wait_from_load   [NUM_QUEUES];
int wait_load        [NUM_QUEUES];
bit settle_ready     [NUM_QUEUES];

// Results by kind, any wait under B or a wait from a load under B0
typedef struct {
  int     longest;
  int     longest_bound;
  int     margin;
  int     margin_count;
  int     margin_bound;
  longint measured;
  longint late;
} claim_stats_t;

claim_stats_t wait_stats            [2];

// Watched queue of the directed test
int           probe_queue = -1;
int           probe_starts;
int           probe_first_wait;
bit           probe_first_from_load;
int           probe_first_load;
int           probe_later_max;

function automatic void claim_take_calendar();
  force_slots = new[claim_regs_len];
  foreach (force_slots[s]) force_slots[s] = claim_regs[s];
  force_bound      = claim_bound(force_slots);
  force_bound_load = claim_bound_load(force_slots);
  foreach (force_slotted[p]) force_slotted[p] = 0;
  foreach (force_slots[s]) if (force_slots[s] < NUM_PORTS) force_slotted[force_slots[s]] = 1;
endfunction

task automatic claim_monitor_start();
  claim_read_calendar();
  claim_take_calendar();
  force_loads = 0;
  foreach (wait_stats[kind]) begin
    wait_stats[kind]        = '{default: 0};
    wait_stats[kind].margin = 1 << 30;
  end
  foreach (wait_count[q]) begin
    wait_count[q]     = 0;
    wait_from_load[q] = 0;
  end
  claim_watch = 1;
endtask

function automatic void claim_wait_end(int q);
  int kind = wait_from_load[q] ? KIND_LOAD : KIND_ANY;
  int bound = wait_bound[q];
  if (q == probe_queue) begin
    if (probe_starts == 0) begin
      probe_first_wait      = wait_count[q];
      probe_first_from_load = wait_from_load[q];
      probe_first_load      = wait_load[q];
    end else if (wait_count[q] > probe_later_max) begin
      probe_later_max = wait_count[q];
    end
    probe_starts++;
  end
  if (claim_watch && wait_count[q] > 0) begin
    wait_stats[kind].measured++;
    if (bound - wait_count[q] < wait_stats[kind].margin) begin
      wait_stats[kind].margin       = bound - wait_count[q];
      wait_stats[kind].margin_count = wait_count[q];
      wait_stats[kind].margin_bound = bound;
    end
  end
endfunction

always @(negedge clk) begin
  if (!rst_n) begin
    wait_void = 0;
    force_age = 3;
    foreach (wait_credits[p]) wait_credits[p] = CREDITS;
    foreach (wait_count[q]) begin
      wait_count[q]     = 0;
      wait_from_load[q] = 0;
      settle_ready[q]   = 0;
    end
  end else begin
    automatic bit load = dut.cfg_cal_load;
    automatic bit deq_start = m_deq_valid && m_deq_ready && m_deq_first;
    automatic int busy[NUM_PORTS];

    if (s_enq_valid && s_enq_ready && (s_enq_length > 256 || $countones(s_enq_dest) != 1))
      wait_void = 1;
    for (int q = 0; q < NUM_QUEUES; q++) if (model.queues[q].size() != 0) busy[q/QUEUES_PER_PORT]++;

    // The strobe takes the registers written up to the previous cycle
    if (load) begin
      claim_take_calendar();
      force_age = 0;
      if (claim_watch) force_loads++;
    end else if (force_age < 3) begin
      force_age++;
    end

    for (int q = 0; q < NUM_QUEUES; q++) begin
      automatic int port = q / QUEUES_PER_PORT;
      automatic int index = q % QUEUES_PER_PORT;
      automatic bit start = deq_start && int'(m_deq_port) == port && int'(m_deq_queue) == index;
      automatic bit ready;
      automatic int kind;
      automatic int bound;

      // First cell of the head packet
      if (start) claim_wait_end(q);
      ready = claim_watch && !wait_void && model.queues[q].size() != 0 && !start &&
          force_slotted[port] && wait_credits[port] != 0 && m_deq_ready &&
          !pause_rx[port*8+model.cfg_prio_map[index]] && (index == NC_QUEUE || busy[port] == 1);

      // Strobe cycle and the next, on the old search
      if (force_age < 2) begin
        settle_ready[q]   = ready && (force_age == 0 || settle_ready[q]);
        wait_count[q]     = 0;
        wait_from_load[q] = 0;
        continue;
      end
      if (!ready) begin
        wait_count[q]     = 0;
        wait_from_load[q] = 0;
        continue;
      end

      if (wait_count[q] == 0) begin
        wait_from_load[q] = force_age == 2 && settle_ready[q];
        wait_load[q]      = force_loads;
      end
      wait_count[q]++;
      kind          = wait_from_load[q] ? KIND_LOAD : KIND_ANY;
      bound         = wait_from_load[q] ? force_bound_load : force_bound;
      wait_bound[q] = bound;
      if (wait_count[q] > wait_stats[kind].longest) begin
        wait_stats[kind].longest       = wait_count[q];
        wait_stats[kind].longest_bound = bound;
      end
      if (wait_count[q] == bound + 1) begin
        wait_stats[kind].late++;
        tb_error($sformatf(
                 "port %0d queue %0d waited more than %0d cycles%s, calendar load %0d",
                 port,
                 index,
                 bound,
                 wait_from_load[q] ? " from the load" : "",
                 force_loads
                 ));
      end
    end

    // Credits as section 5.2 counts them
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (credit_return[p] && wait_credits[p] < CREDITS) wait_credits[p]++;
      if (m_deq_valid && m_deq_ready && int'(m_deq_port) == p) wait_credits[p]--;
    end

    if (s_apb_psel && s_apb_penable && s_apb_pwrite) claim_bus_write();
  end
end

function automatic void claim_report(string name);
  string kinds [2] = '{"", " from a load"};
  string bounds[2] = '{"B", "B0"};
  foreach (wait_stats[kind]) begin
    claim_stats_t stats = wait_stats[kind];
    $display("%s: %0d waits%s, longest %0d cycles against %s %0d, %0d over their bound", name,
             stats.measured, kinds[kind], stats.longest, bounds[kind], stats.longest_bound,
             stats.late);
    if (stats.margin < (1 << 30))
      $display(
          "%s: closest wait%s %0d cycles against %s %0d",
          name,
          kinds[kind],
          stats.margin_count,
          bounds[kind],
          stats.margin_bound
      );
  end
endfunction

// ============================================================================
// Traffic
// ============================================================================
// Single-cell unicast from each port to its own egress queue, kept backlogged
function automatic void claim_feed(int port, int queue_index, int length_max);
  gen_on[port]         = 1;
  gen_rate[port]       = -1;
  gen_len_mode[port]   = LEN_RANDOM;
  gen_len_max[port]    = length_max;
  gen_dest_mode[port]  = DEST_SAME;
  gen_prio[port]       = 0;
  gen_queue[port]      = queue_index;
  gen_queue_span[port] = 1;
  gen_keep[port]       = CLAIM_KEEP;
endfunction

function automatic bit claim_port_idle(int port);
  if (u_ingress.pending_of_port(port) != 0) return 0;
  for (int q = 0; q < QUEUES_PER_PORT; q++)
  if (outstanding(port * QUEUES_PER_PORT + q) != 0) return 0;
  return 1;
endfunction

function automatic bit claim_probe_done(int port);
  return probe_starts >= CLAIM_PROBES && claim_port_idle(port);
endfunction

// ============================================================================
// Directed loads over held claims
// ============================================================================
// Ports 0, 9 and 13 share the claim calendar, each with more than a quarter
// of its 22 slots, and build claims there. The other ports are kept
// backlogged outside it, so each one is eligible as soon as the service
// calendar names it. The slot writes of the service calendar change slots 5
// to 7 and 20 of the claim calendar and land past its length otherwise, so
// the probe port, whose one slot is the last, enters with the length write
// alone. The probe packets wait from the claim calendar on, and the first
// one is counted from the load of the service calendar.
task automatic test_calendar_claims_load(int rounds);
  // verilog_format: off
  int claim_slots[] = '{
      13, 13, 13, 13, 13,  9,  9,  9,  0,  0,  0,  0,  0,  0,  9,  9,  0,  9,  9,  9,
      13,  0
  };
  int service_slots[] = '{
      13, 13, 13, 13, 13,  7,  7,  7,  0,  0,  0,  0,  0,  0,  9,  9,  0,  9,  9,  9,
       8,  0,  0,  2,  3, 17,  4,  5,  6, 16,  7,  8,  9, 17, 10, 11, 12, 16, 13, 14,
      15, 17,  0,  0,  0,  0,  0,  0,  0,  1
  };
  // verilog_format: on
  int probe_port = 1;
  int probe_index = 2;
  bit [31:0] probe_dest = 32'd1 << probe_port;
  int bound;
  int bound_load;
  int worst = -1;
  int service_load;
  longint start;

  watchdog_limit = cycle + 400000;
  if (NUM_PORTS != 18) begin
    tb_error("the claim load test is written for the 18 ports of build A");
    return;
  end
  foreach (claim_slots[s])
    if (claim_slots[s] == probe_port || service_slots[s] == probe_port)
      tb_error($sformatf("the probe port holds slot %0d before the service calendar is in force", s
               ));
  bound      = claim_bound(service_slots);
  bound_load = claim_bound_load(service_slots);
  $display("calendar_claims_load: service calendar of %0d slots, G %0d, B %0d, B0 %0d cycles",
           service_slots.size(), claim_gap(service_slots), bound, bound_load);

  claim_monitor_start();
  set_mac_unlimited();
  for (int p = 0; p < NUM_PORTS; p++) if (p != probe_port) claim_feed(p, 0, 64);
  probe_queue = probe_port * QUEUES_PER_PORT + probe_index;

  for (int round = 0; round < rounds; round++) begin
    // Claims build with the probe backlogged and out of the calendar. The
    // build time steps through the search phases from one round to the next.
    program_calendar(claim_slots);
    wait_cycles(8);
    if (!claim_port_idle(probe_port)) tb_error($sformatf("port %0d holds packets", probe_port));
    probe_starts    = 0;
    probe_later_max = -1;
    for (int i = 0; i < CLAIM_PROBES; i++) push_raw(64, probe_port, 0, probe_dest, probe_index);
    wait_cycles(CLAIM_BUILD + 7 * round);
    if (probe_starts != 0)
      tb_error($sformatf("round %0d: the probe queue was served under the claim calendar", round));
    if (model.queues[probe_queue].size() != CLAIM_PROBES)
      tb_error($sformatf(
               "round %0d: %0d of %0d probe packets on the queue before the load",
               round,
               model.queues[probe_queue].size(),
               CLAIM_PROBES
               ));

    // Service calendar, in force from its length write
    program_calendar(service_slots);
    wait_cycles(2);
    service_load = force_loads;
    if (force_bound_load != bound_load)
      tb_error($sformatf(
               "calendar in force has a B0 of %0d, expected %0d", force_bound_load, bound_load));
    start = cycle;
    do @(posedge clk); while (!claim_probe_done(probe_port) && cycle - start < CLAIM_PROBE_LIMIT);

    $display("calendar_claims_load: round %0d, probe waits %0d from the load, %0d later", round,
             probe_first_wait, probe_later_max);
    if (probe_starts < CLAIM_PROBES) begin
      tb_error($sformatf(
               "round %0d: %0d of %0d probe packets started in %0d cycles",
               round,
               probe_starts,
               CLAIM_PROBES,
               CLAIM_PROBE_LIMIT
               ));
      continue;
    end
    if (!probe_first_from_load || probe_first_load != service_load)
      tb_error($sformatf("round %0d: the probe wait was not counted from the load", round));
    if (probe_first_wait <= 0) tb_error($sformatf("round %0d: no probe wait was counted", round));
    if (probe_first_wait > bound_load)
      tb_error($sformatf(
               "round %0d: the probe queue waited %0d cycles from the load, B0 %0d",
               round,
               probe_first_wait,
               bound_load
               ));
    if (probe_first_wait > worst) worst = probe_first_wait;
  end
  probe_queue = -1;

  $display("calendar_claims_load: %0d rounds, longest probe wait from the load %0d cycles, B0 %0d",
           rounds, worst, bound_load);
  claim_report("calendar_claims_load");
  if (wait_stats[KIND_LOAD].measured == 0) tb_error("no wait from a load was measured");
  stop_generators();
  wait_drained(200000);
  expect_idle_buffer("calendar_claims_load");
endtask

// ============================================================================
// Random rewrites under pauses and credit stalls
// ============================================================================
bit claim_stop;
int claim_busy;
int claim_queue[NUM_PORTS];

// Runs of 1 to 6 slots of one port, each run on another port than the last
function automatic void claim_random_calendar(ref int slots[]);
  int length = rand_range(1, CLAIM_CAL_SLOTS);
  int port = -1;
  int s = 0;
  slots = new[length];
  while (s < length) begin
    int run = rand_range(1, 6);
    int next;
    do next = $urandom % NUM_PORTS; while (NUM_PORTS > 1 && next == port);
    port = next;
    for (int i = 0; i < run && s < length; i++) slots[s++] = port;
  end
endfunction

task automatic claim_pauses();
  claim_busy++;
  while (!claim_stop) begin
    int port = $urandom % NUM_PORTS;
    wait_cycles(rand_range(30, 300));
    peer_pause(port, model.cfg_prio_map[claim_queue[port]], rand_range(8, 120));
  end
  claim_busy--;
endtask

task automatic claim_stalls();
  claim_busy++;
  while (!claim_stop) begin
    int port = $urandom % NUM_PORTS;
    wait_cycles(rand_range(50, 600));
    mc_stall(port);
    wait_cycles(rand_range(20, 300));
    mac_unlimited[port] = 1;
  end
  claim_busy--;
endtask

task automatic test_calendar_claims_rewrite(longint span);
  int     slots      [];
  int     full       [] = new[NUM_PORTS];
  int     writes = 0;
  longint start;

  watchdog_limit = cycle + span + 400000;
  start_pfc_monitor();
  claim_monitor_start();
  set_mac_unlimited();
  for (int p = 0; p < NUM_PORTS; p++) begin
    claim_queue[p] = $urandom % QUEUES_PER_PORT;
    claim_feed(p, claim_queue[p], 256);
  end
  fork
    claim_pauses();
    claim_stalls();
  join_none

  start = cycle;
  while (cycle - start < span) begin
    wait_cycles(rand_range(20, 400));
    claim_random_calendar(slots);
    program_calendar(slots);
    writes++;
  end

  // Every port back in the calendar, every pause and stall lifted
  claim_stop = 1;
  while (claim_busy != 0) @(posedge clk);
  foreach (full[p]) full[p] = p;
  program_calendar(full);
  wait_cycles(200);
  set_mac_unlimited();
  stop_generators();
  wait_drained(200000);
  expect_idle_buffer("calendar_claims_rewrite");

  $display("calendar_claims_rewrite: %0d calendars written in %0d loads", writes, force_loads);
  claim_report("calendar_claims_rewrite");
  if (writes < 20) tb_error($sformatf("only %0d calendars written", writes));
  if (wait_stats[KIND_ANY].measured == 0) tb_error("no wait was measured");
  if (wait_stats[KIND_LOAD].measured == 0) tb_error("no wait from a load was measured");
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic claim_tests(input string name, output bit found);
  found = 1;
  case (name)
    "calendar_claims_load":    test_calendar_claims_load(16);
    "calendar_claims_rewrite": test_calendar_claims_rewrite(24000);
    default:                   found = 0;
  endcase
endtask
