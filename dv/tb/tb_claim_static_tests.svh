// ============================================================================
// tb_claim_static_tests.svh : service bound under one calendar with claims
// ============================================================================

// ============================================================================
// Settings
// ============================================================================
localparam int STATIC_LEN = 64;
localparam int STATIC_KEEP = 3;
localparam int STATIC_ROUNDS = 24;
localparam int STATIC_SETTLE = 8;
localparam int STATIC_DRAIN = 3000;
localparam int STATIC_PICK_SPAN = 400;
localparam int STATIC_IDLE_PATH = 9;
localparam int STATIC_COPY_READ = 3;
localparam int STATIC_CLAIM_MAX = 16;
localparam int STATIC_CLAIM_PORTS = (NUM_PORTS - 1 < 4) ? NUM_PORTS - 1 : 4;
localparam int STATIC_CLAIMS = STATIC_CLAIM_MAX * STATIC_CLAIM_PORTS;

// ============================================================================
// Calendar shape
// ============================================================================
function automatic bit static_legal(int slots[]);
  if (slots.size() < 1 || slots.size() > `RP_CAL_SLOTS) return 0;
  foreach (slots[s]) if (slots[s] < 0 || slots[s] >= NUM_PORTS) return 0;
  return 1;
endfunction

function automatic int static_slot_count(int slots[], int port);
  int count = 0;
  foreach (slots[s]) if (slots[s] == port) count++;
  return count;
endfunction

// Largest distance between two slots of one port, taken round the calendar,
// so a port with one slot gives the calendar length
function automatic int static_gap(int slots[]);
  int first[NUM_PORTS];
  int last[NUM_PORTS];
  bit held[NUM_PORTS];
  int gap = 0;
  foreach (slots[s]) begin
    int port = slots[s];
    if (held[port] && s - last[port] > gap) gap = s - last[port];
    if (!held[port]) first[port] = s;
    held[port] = 1;
    last[port] = s;
  end
  for (int port = 0; port < NUM_PORTS; port++)
  if (held[port] && first[port] + slots.size() - last[port] > gap)
    gap = first[port] + slots.size() - last[port];
  return gap;
endfunction

// B without the claims that other ports hold when the wait starts
function automatic int static_bound_bare(int slots[]);
  return STATIC_IDLE_PATH + STATIC_COPY_READ + (static_gap(slots) - 1) + (NUM_PORTS - 1);
endfunction

function automatic int static_bound(int slots[]);
  return static_bound_bare(slots) + STATIC_CLAIMS;
endfunction

// ============================================================================
// Waits of the watched queues
// ============================================================================
// A wait runs from the cycle after the packet's last grant, or after the
// queue's previous first cell, up to its own first cell on m_deq. Only
// cycles with the queue unpaused, m_deq_ready high and a credit held by the
// port are counted, and any other cycle starts the count again.
bit     static_on;
bit     static_watch;
bit     static_port_watched   [NUM_PORTS];
int     static_queue;
int     static_bound_now;
int     static_bound_bare_now;
int     static_requests       [        $];
int     static_waiting        [NUM_PORTS];
int     static_run            [NUM_PORTS];
int     static_credits        [NUM_PORTS];
bit     static_late           [NUM_PORTS];
longint static_wait_from      [NUM_PORTS];
longint static_sent           [NUM_PORTS];
longint static_waits;
int     static_max;
int     static_max_port;
longint static_max_at;
longint static_late_waits;
longint static_bare_waits;

// Picks of the recent past and the round in progress, for the report of a
// late wait
longint static_pick_cycle     [        $];
int     static_pick_port      [        $];
string  static_note;

function automatic void static_clear_stats();
  static_waits      = 0;
  static_max        = 0;
  static_max_port   = -1;
  static_max_at     = -1;
  static_late_waits = 0;
  static_bare_waits = 0;
endfunction

function automatic void static_report_late(int port);
  string picks = "";
  int    shown = 0;
  foreach (static_pick_cycle[i])
  if (static_pick_cycle[i] >= static_wait_from[port] && shown < 120) begin
    picks = {picks, $sformatf(" %0d@%0d", static_pick_port[i], static_pick_cycle[i])};
    shown++;
  end
  $display("[%0d] calendar_claims_static: %s", cycle, static_note);
  $display("[%0d] calendar_claims_static: port %0d waits from cycle %0d, picks (port@cycle):%s",
           cycle, port, static_wait_from[port], picks);
endfunction

always @(posedge clk) begin
  if (!rst_n || !static_on) begin
    static_requests.delete();
    static_pick_cycle.delete();
    static_pick_port.delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      static_waiting[p] = 0;
      static_run[p]     = 0;
      static_credits[p] = `RP_CREDITS_PER_PORT;
      static_late[p]    = 0;
    end
  end else begin
    automatic bit deq_hs = m_deq_valid && m_deq_ready;
    automatic int joined = -1;

    if (dut.u_sched.pick_valid) begin
      static_pick_cycle.push_back(cycle);
      static_pick_port.push_back(int'(dut.u_sched.pick_queue) / QUEUES_PER_PORT);
    end
    while (static_pick_cycle.size() != 0 && static_pick_cycle[0] < cycle - STATIC_PICK_SPAN) begin
      void'(static_pick_cycle.pop_front());
      void'(static_pick_port.pop_front());
    end

    // Requests in order, so each first grant names its request
    if (m_grant_valid && m_grant_ready && m_grant_first && static_requests.size() != 0) begin
      automatic int port = static_requests.pop_front();
      if (port >= 0 && !m_grant_drop) joined = port;
    end
    if (s_enq_valid && s_enq_ready) begin
      automatic int port = -1;
      if (s_enq_length > STATIC_LEN)
        tb_error($sformatf("request of %0d bytes in a single-cell test", s_enq_length));
      for (int p = 0; p < NUM_PORTS; p++)
      if (static_port_watched[p] && s_enq_dest == DEST_W'(1) << p &&
          int'(s_enq_queue) == static_queue)
        port = p;
      static_requests.push_back(port);
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic bit start;
      automatic bit open;
      start = deq_hs && m_deq_first && int'(m_deq_port) == p && int'(m_deq_queue) == static_queue;
      open = static_watch && static_port_watched[p] && static_waiting[p] != 0 && m_deq_ready &&
          static_credits[p] != 0 && !pause_rx[p*8+model.cfg_prio_map[static_queue]] && !start;
      if (open) begin
        if (static_run[p] == 0) static_wait_from[p] = cycle;
        static_run[p]++;
        if (static_run[p] > static_bound_now && !static_late[p]) begin
          static_late[p] = 1;
          static_late_waits++;
          tb_errors++;
          $error("port %0d queue %0d waited more than %0d cycles", p, static_queue,
                 static_bound_now);
          static_report_late(p);
        end
      end else begin
        if (start && static_watch && static_port_watched[p]) begin
          static_waits++;
          if (static_run[p] > static_bound_bare_now) static_bare_waits++;
          if (static_run[p] > static_max) begin
            static_max      = static_run[p];
            static_max_port = p;
            static_max_at   = static_wait_from[p];
          end
        end
        static_run[p]  = 0;
        static_late[p] = 0;
      end
      if (start) static_sent[p]++;
      if (start && static_waiting[p] != 0) static_waiting[p]--;
      if (joined == p) static_waiting[p]++;
      static_credits[p] += ((credit_return[p] && static_credits[p] < `RP_CREDITS_PER_PORT) ? 1 : 0)
                           - ((deq_hs && int'(m_deq_port) == p) ? 1 : 0);
    end
  end
end

// ============================================================================
// Traffic
// ============================================================================
// Lowest queue of the given priority, or of the given priority followed by
// the next one, so that one generator keeps both backlogged
function automatic int static_queue_of(int prio, bit pair);
  for (int q = 0; q < QUEUES_PER_PORT - 1; q++)
  if (model.cfg_prio_map[q] == prio && (!pair || model.cfg_prio_map[q+1] == prio + 1)) return q;
  return -1;
endfunction

function automatic void static_feed(int port, int queue, int span);
  gen_on[port]         = 1;
  gen_rate[port]       = -1;
  gen_len[port]        = STATIC_LEN;
  gen_prio[port]       = 0;
  gen_dest_mode[port]  = DEST_SAME;
  gen_queue[port]      = queue;
  gen_queue_span[port] = span;
  gen_keep[port]       = STATIC_KEEP;
endfunction

task automatic static_pause(int port, int prio, bit level);
  pause_rx[port*8+prio] <= level;
endtask

// Short pauses of one priority, or of both, and credit stalls on the
// ports that hold claims. A stall or a pause of both priorities leaves the
// port without an eligible queue, so its claims lapse. Quiet rounds let the
// claims build up undisturbed.
bit static_running;
bit static_quiet;

task automatic static_disturb(int holders[]);
  while (static_running) begin
    int port = holders[$urandom%holders.size()];
    int kind = $urandom % 4;
    wait_cycles(rand_range(6, 80));
    if (static_quiet) continue;
    case (kind)
      0, 1: begin
        int prio = kind;
        static_pause(port, prio, 1'b1);
        wait_cycles(rand_range(1, 12));
        static_pause(port, prio, 1'b0);
      end
      2: begin
        static_pause(port, 0, 1'b1);
        static_pause(port, 1, 1'b1);
        wait_cycles(rand_range(1, 8));
        static_pause(port, 0, 1'b0);
        static_pause(port, 1, 1'b0);
      end
      default: begin
        mac_unlimited[port] = 0;
        wait_cycles(rand_range(8, 60));
        mac_unlimited[port] = 1;
      end
    endcase
  end
endtask

task automatic static_wait_sent(int port, longint target);
  longint start = cycle;
  while (static_sent[port] < target && cycle - start < STATIC_DRAIN) @(posedge clk);
  if (static_sent[port] < target)
    tb_error($sformatf("port %0d sent %0d of %0d watched packets", port, static_sent[port], target
             ));
endtask

// Each round pauses the gated priority of every port outside the claim
// holders and one mover, so the calendar turns over the holders' slots
// while few ports are eligible. The gate opens as a burst of the watched
// queue joins, and the mover is most often the port after the watched slot.
task automatic static_rounds(int slots[], int holders[], int watched[], int rounds);
  int gated_prio = 2;
  bit holder[NUM_PORTS];
  bit in_calendar[NUM_PORTS];

  foreach (holders[i]) holder[holders[i]] = 1;
  foreach (slots[s]) in_calendar[slots[s]] = 1;

  for (int round = 0; round < rounds; round++) begin
    int     port = watched[round%watched.size()];
    int     count = rand_range(1, 3);
    int     gate = (round % 4 == 3) ? 0 : rand_range(30, 200);
    int     mover = -1;
    int     after = -1;
    longint target;

    foreach (slots[s]) if (slots[s] == port) after = slots[(s+1)%slots.size()];
    case ($urandom % 4)
      0: mover = -1;
      1: mover = slots[$urandom%slots.size()];
      default: mover = after;
    endcase
    if (mover >= 0 && (holder[mover] || static_port_watched[mover])) mover = -1;
    static_quiet = gate != 0 && $urandom % 2 == 0;

    static_note = $sformatf("round %0d, gate %0d from %0d, mover %0d, burst %0d", round, gate,
                            cycle, mover, count);
    if (static_quiet) static_note = {static_note, ", quiet"};

    // Gate on
    if (gate != 0)
      for (int p = 0; p < NUM_PORTS; p++)
      if (in_calendar[p] && !holder[p] && !static_port_watched[p] && p != mover)
        static_pause(p, gated_prio, 1'b1);
    wait_cycles(gate);

    // Burst of the watched queue, and the gate off once it joins
    target = static_sent[port] + count;
    for (int i = 0; i < count; i++) push_raw(STATIC_LEN, port, 0, 32'd1 << port, static_queue);
    if (gate != 0) begin
      longint start = cycle;
      while (static_waiting[port] == 0 && cycle - start < STATIC_DRAIN) @(posedge clk);
      wait_cycles(rand_range(0, 4));
      for (int p = 0; p < NUM_PORTS; p++) static_pause(p, gated_prio, 1'b0);
      static_note = {static_note, $sformatf(", open at cycle %0d", cycle)};
    end
    static_wait_sent(port, target);
    wait_cycles(rand_range(0, slots.size()));
  end
endtask

// One calendar, loaded with the block idle and held for every round
task automatic static_phase(string name, int slots[], int holders[], int watched[], int rounds);
  bit     fed          [NUM_PORTS];
  int     holder_queue;
  int     gated_queue;
  int     gap;
  longint start;
  longint total = 0;

  holder_queue = static_queue_of(0, 1);
  gated_queue  = static_queue_of(2, 0);
  gap          = static_gap(slots);

  if (!static_legal(slots)) begin
    tb_error($sformatf("%s: calendar of %0d slots is not legal", name, slots.size()));
    return;
  end
  foreach (watched[i]) begin
    int held = static_slot_count(slots, watched[i]);
    if (held != 1)
      tb_error($sformatf("%s: watched port %0d holds %0d slots, not one", name, watched[i], held));
  end
  if (holder_queue < 0 || gated_queue < 0) begin
    tb_error("no queues for priorities 0, 1 and 2");
    return;
  end

  // Calendar, then its bound
  program_calendar(slots);
  u_apb.expect_read(REG_CAL_LEN, slots.size());
  wait_cycles(STATIC_SETTLE);
  static_bound_now      = static_bound(slots);
  static_bound_bare_now = static_bound_bare(slots);
  foreach (static_port_watched[p]) static_port_watched[p] = 0;
  foreach (watched[i]) static_port_watched[watched[i]] = 1;

  // Claim holders on two priorities, other calendar ports on the gated one
  set_mac_unlimited();
  for (int p = 0; p < NUM_PORTS; p++) mac_rate[p] = 0;
  foreach (holders[i]) begin
    static_feed(holders[i], holder_queue, 2);
    fed[holders[i]] = 1;
  end
  foreach (slots[s]) begin
    if (!fed[slots[s]] && !static_port_watched[slots[s]]) static_feed(slots[s], gated_queue, 1);
    fed[slots[s]] = 1;
  end
  wait_cycles(300);

  static_clear_stats();
  foreach (cal_picks[p]) cal_picks[p] = 0;
  cal_watch      = 1;
  static_watch   = 1;
  static_running = 1;
  start          = cycle;
  fork
    static_disturb(holders);
    begin
      static_rounds(slots, holders, watched, rounds);
      static_running = 0;
    end
  join
  static_quiet = 0;
  static_watch = 0;
  cal_watch    = 0;

  // Report
  foreach (cal_picks[p]) total += cal_picks[p];
  $display("%s: %0d slots, G %0d, B %0d cycles, %0d cycles held", name, slots.size(), gap,
           static_bound_now, cycle - start);
  foreach (holders[i]) begin
    int  held = static_slot_count(slots, holders[i]);
    real share = real'(cal_picks[holders[i]]) / real'((total > 0) ? total : 1);
    $display("%s: claim holder port %0d with %0d slots took %.4f of %0d packet starts", name,
             holders[i], held, share, total);
  end
  $display("%s: %0d waits counted, largest %0d cycles (port %0d from cycle %0d), B %0d", name,
           static_waits, static_max, static_max_port, static_max_at, static_bound_now);
  $display("%s: %0d waits longer than %0d cycles, B without its claims term", name,
           static_bare_waits, static_bound_bare_now);
  if (static_waits < rounds) tb_error($sformatf("%s: only %0d waits counted", name, static_waits));
  if (static_late_waits != 0)
    tb_error($sformatf("%s: %0d waits longer than B", name, static_late_waits));

  // Idle again before the next load
  stop_generators();
  pause_rx = '0;
  set_mac_unlimited();
  wait_drained(200000);
endtask

task automatic test_calendar_claims_static();
  int rounds = STATIC_ROUNDS;
  void'($value$plusargs("CLAIM_ROUNDS=%d", rounds));
  watchdog_limit = cycle + 80000 + 3000 * rounds;
  static_on    = 1;
  static_queue = static_queue_of(0, 0);

  // verilog_format: off
  if (BUILD == `RP_BUILD_B) begin
    // Two runs of 17, then short runs, then the shortest calendar with runs
    static_phase("calendar_claims_static runs of 17",
                 '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 2, 1, 1, 1, 1, 1, 1, 1, 1,
                   1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2,
                   2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 3}, '{0, 1}, '{3}, rounds);
    static_phase("calendar_claims_static runs of 4",
                 '{0, 0, 0, 0, 2, 1, 1, 1, 1, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2,
                   2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 3, 2}, '{0, 1}, '{3}, rounds);
    static_phase("calendar_claims_static 13 slots", '{0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 2, 3, 2},
                 '{0, 1}, '{3}, rounds);
  end else begin
    // Three runs of 17, above a quarter of the slots each
    static_phase("calendar_claims_static runs of 17",
                 '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1,
                   1, 1, 1, 1, 1, 1, 1, 1, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 3,
                   4, 16, 5, 6, 7, 8, 9, 10, 17, 11, 12, 13}, '{0, 1, 2}, '{16, 17}, rounds);

    // Three runs of 4 among spread slots, 40 long
    static_phase("calendar_claims_static runs of 4",
                 '{0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2, 2, 3, 4, 5, 6, 7, 8, 9, 17, 3, 10, 11, 12,
                   13, 14, 15, 4, 5, 6, 7, 8, 16, 9, 10, 11, 12, 13, 14, 15}, '{0, 1, 2},
                 '{16, 17}, rounds);

    // Four holders, two runs of 16 and two of 5
    static_phase("calendar_claims_static four holders",
                 '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1,
                   1, 1, 1, 1, 1, 1, 2, 2, 2, 2, 2, 3, 3, 3, 3, 3, 4, 5, 6, 7, 17, 4, 8, 9, 10,
                   11, 16, 12, 13, 14, 15, 5, 6, 7, 8, 9, 10, 11}, '{0, 1, 2, 3}, '{16, 17},
                 rounds);
  end
  // verilog_format: on
  static_on = 0;
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic claim_static_tests(input string name, output bit found);
  found = 1;
  case (name)
    "calendar_claims_static": test_calendar_claims_static();
    default:                  found = 0;
  endcase
endtask
