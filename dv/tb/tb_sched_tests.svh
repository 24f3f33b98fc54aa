// ============================================================================
// tb_sched_tests.svh : scheduler quantum, round and priority tests
// ============================================================================

// ============================================================================
// Settings
// ============================================================================
localparam int SCHED_FRAME = 9216;
localparam int SCHED_LEN = 1500;
localparam int SCHED_NC_LAG = 3;
localparam int SCHED_APPLY_LAG = 8;
localparam int QUEUES_PER_GROUP = QUEUES_PER_PORT / CLASS_GROUPS;

// ============================================================================
// Pick log of one egress port
// ============================================================================
int     sched_port = -1;
int     sched_queue     [$];
int     sched_len       [$];
longint sched_start     [$];
longint sched_lo        [$];
longint sched_end       [$];
longint sched_append    [$];

// The handshake seen here completes at the next edge, where the model pops
// the packet, so its append cycle is read from the model before that edge.
always @(negedge clk) begin
  if (rst_n && sched_port >= 0 && m_deq_valid && m_deq_ready && m_deq_port == sched_port) begin
    if (m_deq_first) begin
      automatic int n = sched_queue.size();
      automatic int gq = sched_port * QUEUES_PER_PORT + int'(m_deq_queue);
      automatic longint appended = -1;
      if (model.queues[gq].size() > 0) appended = model.queues[gq][0].t_last_grant;
      sched_queue.push_back(int'(m_deq_queue));
      sched_len.push_back(0);
      sched_start.push_back(cycle + 1);
      sched_lo.push_back((n >= 2) ? sched_end[n-2] - PICK_SLACK : 0);
      sched_end.push_back(-1);
      sched_append.push_back(appended);
    end
    sched_len[sched_len.size()-1] += int'(m_deq_bytes);
    if (m_deq_last) sched_end[sched_end.size()-1] = cycle + 1;
  end
end

// Picks whose last cell has left
function automatic int done_picks();
  if (sched_end.size() > 0 && sched_end[$] < 0) return sched_end.size() - 1;
  return sched_end.size();
endfunction

function automatic int group_of_queue(int q);
  return q / QUEUES_PER_GROUP;
endfunction

task automatic wait_picks(int count);
  int target = sched_queue.size() + count;
  while (sched_queue.size() < target) @(posedge clk);
endtask

// ============================================================================
// Feeder that keeps chosen queues of one port backlogged
// ============================================================================
int feed_port = -1;
int feed_depth = 6;
int feed_prios = 1;
int feed_count;
bit feed_on        [QUEUES_PER_PORT];
int feed_len       [QUEUES_PER_PORT];

// Requests for a queue that are not yet on its list, the one on s_enq aside
function automatic int outstanding(int gq);
  int sum = model.queues[gq].size();
  foreach (raw_q[i])
  if (raw_q[i].queue == gq % QUEUES_PER_PORT && raw_q[i].dest[gq/QUEUES_PER_PORT]) sum++;
  foreach (model.pend[i]) if (!model.pend[i].malformed && model.pend[i].gq == gq) sum++;
  if (model.granting != null && model.granting.gq == gq) sum++;
  return sum;
endfunction

// A feed length of 0 mixes 9,000-byte and 1,500-byte frames. Ingress
// priorities rotate over 0 to feed_prios - 1.
always @(posedge clk) begin
  if (rst_n && feed_port >= 0) begin
    for (int q = 0; q < QUEUES_PER_PORT; q++) begin
      if (feed_on[q] && outstanding(feed_port * QUEUES_PER_PORT + q) < feed_depth) begin
        automatic int len = feed_len[q];
        automatic int prio = feed_count % feed_prios;
        if (len == 0) len = (($urandom % 3) == 0) ? 9000 : 1500;
        push_raw(len, (feed_port + 1 + q) % NUM_PORTS, prio, 32'd1 << feed_port, q);
        feed_count++;
      end
    end
  end
end

// Cycles in which a fed queue held no packet, which would void a share
longint feed_empty;

always @(posedge clk) begin
  if (rst_n && feed_port >= 0)
    foreach (feed_on[q])
    if (feed_on[q] && model.queues[feed_port*QUEUES_PER_PORT+q].size() == 0) feed_empty++;
end

function automatic void feed_queues(int port, int queues[], int len);
  feed_port = port;
  foreach (queues[i]) begin
    feed_on[queues[i]]  = 1;
    feed_len[queues[i]] = len;
  end
endfunction

function automatic void feed_stop();
  foreach (feed_on[q]) feed_on[q] = 0;
endfunction

task automatic wait_fed(int port, int queues[], int depth);
  bit short;
  do begin
    @(posedge clk);
    short = 0;
    foreach (queues[i]) if (model.queues[port*QUEUES_PER_PORT+queues[i]].size() < depth) short = 1;
  end while (short);
endtask

// ============================================================================
// Quanta
// ============================================================================
task automatic write_shadow(int port, int queue_quanta[], int group_quanta[]);
  for (int q = 0; q < QUEUES_PER_PORT; q++)
    u_apb.write(REG_Q_QUANTUM_SHADOW + 16'((port * QUEUES_PER_PORT + q) * 4), queue_quanta[q]);
  for (int g = 0; g < CLASS_GROUPS; g++)
    u_apb.write(REG_G_QUANTUM_SHADOW + 16'((port * CLASS_GROUPS + g) * 4), group_quanta[g]);
endtask

// Quanta of the listed entries, the rest at one maximum frame
function automatic void fill_quanta(ref int queue_quanta[], ref int group_quanta[],
                                    input int queue_values[], input int group_values[]);
  queue_quanta = new[QUEUES_PER_PORT];
  group_quanta = new[CLASS_GROUPS];
  foreach (queue_quanta[q]) queue_quanta[q] = (q < queue_values.size()) ? queue_values[q] : 9216;
  foreach (group_quanta[g]) group_quanta[g] = (g < group_values.size()) ? group_values[g] : 9216;
endfunction

// Model deficits of the port become ranges after picks of unknown quanta
function automatic void model_forget_port(int port, int deficit_max);
  model.drr_cur_g[port] = -1;
  for (int g = 0; g < CLASS_GROUPS; g++) begin
    model.drr_cur_q[port][g]   = -1;
    model.drr_gdef_lo[port][g] = 1 - SCHED_FRAME;
    model.drr_gdef_hi[port][g] = deficit_max;
  end
  for (int q = 0; q < QUEUES_PER_PORT; q++) begin
    model.drr_qdef_lo[port*QUEUES_PER_PORT+q] = 1 - SCHED_FRAME;
    model.drr_qdef_hi[port*QUEUES_PER_PORT+q] = deficit_max;
  end
endfunction

// ============================================================================
// Turns
// ============================================================================
int turn_group[$];
int turn_bytes[$];
int turn_first[$];
int turn_last [$];

// Runs of DRR picks of one group, from pick first on. A network-control pick
// interrupts a run without ending it.
function automatic void group_turns(int first);
  turn_group.delete();
  turn_bytes.delete();
  turn_first.delete();
  turn_last.delete();
  for (int i = first; i < sched_queue.size(); i++) begin
    int g;
    if (sched_queue[i] == NC_QUEUE) continue;
    g = group_of_queue(sched_queue[i]);
    if (turn_group.size() == 0 || turn_group[$] != g) begin
      turn_group.push_back(g);
      turn_bytes.push_back(0);
      turn_first.push_back(i);
      turn_last.push_back(i);
    end
    turn_bytes[$] += sched_len[i];
    turn_last[$] = i;
  end
endfunction

int qturn_queue[$];
int qturn_bytes[$];
int qturn_first[$];

// Runs of one queue among the picks of group g, from pick first on
function automatic void queue_turns(int g, int first);
  qturn_queue.delete();
  qturn_bytes.delete();
  qturn_first.delete();
  for (int i = first; i < sched_queue.size(); i++) begin
    int q = sched_queue[i];
    if (q == NC_QUEUE || group_of_queue(q) != g) continue;
    if (qturn_queue.size() == 0 || qturn_queue[$] != q) begin
      qturn_queue.push_back(q);
      qturn_bytes.push_back(0);
      qturn_first.push_back(i);
    end
    qturn_bytes[$] += sched_len[i];
  end
endfunction

// A turn of fixed-length frames sends (quantum - frame, quantum + frame) bytes
function automatic bit turn_fits(int bytes, int quantum);
  return bytes > quantum - SCHED_LEN && bytes < quantum + SCHED_LEN;
endfunction

// Order of the active groups: 1 ascending, -1 descending, 0 mixed
function automatic int round_direction(int groups[], int first_turn);
  int up = 0;
  int down = 0;
  int n = groups.size();
  for (int k = first_turn + 1; k < turn_group.size(); k++) begin
    int from = -1;
    int to = -1;
    foreach (groups[i]) begin
      if (groups[i] == turn_group[k-1]) from = i;
      if (groups[i] == turn_group[k]) to = i;
    end
    if (from < 0 || to < 0) return 0;
    if ((to - from + n) % n == 1) up++;
    else if ((to - from + n) % n == n - 1) down++;
  end
  if (n == 2) return 1;
  if (down == 0 && up > 0) return 1;
  if (up == 0 && down > 0) return -1;
  return 0;
endfunction

function automatic bit turn_wraps(int k, int direction);
  if (k == 0) return 0;
  return (direction > 0) ? turn_group[k] <= turn_group[k-1] : turn_group[k] >= turn_group[k-1];
endfunction

// ============================================================================
// Shares
// ============================================================================
// Largest distance of a group's or queue's bytes from its weighted share
// over every prefix of picks first to last - 1, less one quantum and one
// maximum frame. Queue shares are taken of their group's bytes.
function automatic longint share_excess(int first, int last, int queues[], int queue_quanta[],
                                        int group_quanta[], output int worst_index);
  longint bytes_q                 [QUEUES_PER_PORT];
  longint bytes_g                 [   CLASS_GROUPS];
  longint total = 0;
  longint group_sum = 0;
  longint queue_sum               [   CLASS_GROUPS];
  bit     group_active            [   CLASS_GROUPS];
  longint worst = -(64'sd1 << 40);
  worst_index = -1;
  foreach (queues[i]) begin
    int g = group_of_queue(queues[i]);
    if (!group_active[g]) group_sum += group_quanta[g];
    group_active[g] = 1;
    queue_sum[g] += queue_quanta[queues[i]];
  end
  for (int i = first; i < last; i++) begin
    int q = sched_queue[i];
    if (q == NC_QUEUE) continue;
    bytes_q[q] += sched_len[i];
    bytes_g[group_of_queue(q)] += sched_len[i];
    total += sched_len[i];
    foreach (queues[k]) begin
      int     r = queues[k];
      int     g = group_of_queue(r);
      longint off_g = bytes_g[g] - total * group_quanta[g] / group_sum;
      longint off_q = bytes_q[r] - bytes_g[g] * queue_quanta[r] / queue_sum[g];
      if (off_g < 0) off_g = -off_g;
      if (off_q < 0) off_q = -off_q;
      off_g -= group_quanta[g] + SCHED_FRAME;
      off_q -= queue_quanta[r] + SCHED_FRAME;
      if (off_g > worst || off_q > worst) worst_index = i;
      if (off_g > worst) worst = off_g;
      if (off_q > worst) worst = off_q;
    end
  end
  return worst;
endfunction

function automatic void report_bytes(string name, int first, int last, int queues[]);
  longint bytes_q[QUEUES_PER_PORT];
  for (int i = first; i < last; i++) bytes_q[sched_queue[i]] += sched_len[i];
  foreach (queues[k])
  $display(
      "%s: queue %0d sent %0d bytes over picks %0d to %0d",
      name,
      queues[k],
      bytes_q[queues[k]],
      first,
      last - 1
  );
endfunction

task automatic check_shares(string name, int first, int last, int queues[], int queue_quanta[],
                            int group_quanta[]);
  int     at;
  longint worst = share_excess(first, last, queues, queue_quanta, group_quanta, at);
  report_bytes(name, first, last, queues);
  $display("%s: %0d cycles with a fed queue empty", name, feed_empty);
  if (feed_empty != 0) tb_error($sformatf("%s: a fed queue ran empty", name));
  $display("%s: worst share excess over one quantum plus 9216 bytes: %0d bytes (pick %0d)", name,
           worst, at);
  if (last - first < 50) tb_error($sformatf("%s: only %0d picks to measure", name, last - first));
  if (worst > 0)
    tb_error($sformatf("%s: share exceeded by %0d bytes at pick %0d", name, worst, at));
endtask

// ============================================================================
// Quantum rewrite under backlog, then on an idle port
// ============================================================================
task automatic test_quantum_rewrite();
  int port = 16;
  int active    [] = '{0, 1, 2, 3, 4, 5};
  int groups    [] = '{0, 1, 2};
  int quanta_old[], groups_old[], quanta_new[], groups_new[];
  int quanta_idle[], groups_idle[];
  int settle_pick, shadow_pick, apply_pick, end_pick;
  longint apply_lo, apply_hi;
  int direction, first_turn, first_new, boundary, wrap_pick;
  int rounds_before, rounds_after, rest_group, filler_q, idle_pick;
  int old_turns = 0;
  int new_turns = 0;

  watchdog_limit = cycle + 400000;
  fill_quanta(quanta_old, groups_old, '{3000, 9000, 6000, 12000, 9000, 4500},
              '{30000, 12000, 9000});
  fill_quanta(quanta_new, groups_new, '{9000, 3000, 13500, 4500, 3000, 12000},
              '{15000, 27000, 20000});
  fill_quanta(quanta_idle, groups_idle, '{4500, 10500, 7500, 9000, 12000, 6000},
              '{24000, 12000, 33000});
  program_quanta(port, quanta_old, groups_old);
  model.set_quanta(port, quanta_old, groups_old);

  // Old quanta under backlog
  set_mac_unlimited();
  sched_port = port;
  feed_queues(port, active, SCHED_LEN);
  wait_fed(port, active, 4);
  wait_cycles(1000);
  settle_pick = sched_queue.size();
  feed_empty  = 0;

  // Shadow rewrite in mid-round, applied a round and a half later
  wait_picks(20);
  while (group_of_queue(sched_queue[$]) != 1) @(posedge clk);
  wait_picks(2);
  shadow_pick = sched_queue.size();
  write_shadow(port, quanta_new, groups_new);
  wait_picks(50);
  while (group_of_queue(sched_queue[$]) != 1) @(posedge clk);
  wait_picks(2);
  apply_pick = sched_queue.size();
  model.drr_check_enable = 0;
  apply_lo = cycle;
  u_apb.write(REG_APPLY, 32'd1 << port);
  apply_hi = cycle;
  wait_picks(100);
  model.set_quanta(port, quanta_new, groups_new);
  model_forget_port(port, 33000);
  model.drr_check_enable = 1;
  wait_picks(300);
  end_pick = done_picks();

  // Group turns: each fits the old or the new quantum of its group
  group_turns(settle_pick);
  first_turn = 1;
  direction  = round_direction(groups, first_turn);
  $display("quantum_rewrite: %0d group turns, rounds %0s", turn_group.size(),
           (direction > 0) ? "ascending" : (direction < 0) ? "descending" : "out of order");
  if (direction == 0) tb_error("group turns do not follow one round-robin order");
  first_new = -1;
  for (int k = first_turn; k < turn_group.size() - 1; k++) begin
    int g = turn_group[k];
    bit fits_old = turn_fits(turn_bytes[k], groups_old[g]);
    bit fits_new = turn_fits(turn_bytes[k], groups_new[g]);
    if (!fits_old && !fits_new)
      tb_error($sformatf(
               "group %0d turn at pick %0d sent %0d bytes, quanta %0d or %0d",
               g,
               turn_first[k],
               turn_bytes[k],
               groups_old[g],
               groups_new[g]
               ));
    if (fits_new && first_new < 0) first_new = k;
    if (fits_old) old_turns++;
    else new_turns++;
  end
  if (first_new < 0) begin
    tb_error("the new group quanta never took effect");
    first_new = turn_group.size() - 1;
  end

  // The boundary is the round start at or just before the first new turn.
  // Whether the turn that begins the round takes the old or the new group
  // quantum is left open, because the pointer wrap and the copy coincide.
  boundary = first_new;
  while (boundary > first_turn && !turn_wraps(boundary, direction)) boundary--;
  wrap_pick = turn_first[boundary];
  if (first_new > boundary + 1)
    tb_error($sformatf(
             "new quanta from pick %0d, in mid-round after the wrap at pick %0d",
             turn_first[first_new],
             wrap_pick
             ));
  for (int k = first_new + 1; k < turn_group.size() - 1; k++)
    if (!turn_fits(turn_bytes[k], groups_new[turn_group[k]]))
      tb_error($sformatf(
               "group %0d turn at pick %0d sent %0d bytes after the new quanta",
               turn_group[k],
               turn_first[k],
               turn_bytes[k]
               ));

  // First boundary after the apply write
  rounds_before = 0;
  rounds_after  = 0;
  for (int k = first_turn + 1; k < turn_group.size() - 1; k++) begin
    if (!turn_wraps(k, direction)) continue;
    if (k > boundary) rounds_after++;
    if (k < boundary && turn_first[k] > shadow_pick) rounds_before++;
    if (k < boundary && sched_lo[turn_last[k-1]] > apply_hi + SCHED_APPLY_LAG)
      tb_error($sformatf(
               "old quanta kept past the wrap at pick %0d after APPLY at cycle %0d",
               turn_first[k],
               apply_lo
               ));
  end
  $display("quantum_rewrite: shadow written at pick %0d, APPLY at pick %0d (cycle %0d)",
           shadow_pick, apply_pick, apply_lo);
  $display(
      "quantum_rewrite: new quanta from the wrap at pick %0d (cycle %0d), turn there %0s quantum",
      wrap_pick, sched_start[wrap_pick], (first_new == boundary) ? "new" : "old");
  $display(
      "quantum_rewrite: %0d old and %0d new group turns, %0d wraps between shadow and boundary",
      old_turns, new_turns, rounds_before);
  if (sched_start[wrap_pick] < apply_lo)
    tb_error($sformatf(
             "new quanta at pick %0d, cycle %0d, before APPLY at cycle %0d",
             wrap_pick,
             sched_start[wrap_pick],
             apply_lo
             ));
  if (rounds_before < 1) tb_error("no round passed between the shadow write and APPLY");
  if (rounds_after < 4) tb_error($sformatf("only %0d rounds after the boundary", rounds_after));

  // Queue turns: old quantum when begun before the boundary, new after
  foreach (groups[i]) begin
    queue_turns(groups[i], settle_pick);
    for (int k = 1; k < qturn_queue.size() - 1; k++) begin
      int q = qturn_queue[k];
      bit fits_old = turn_fits(qturn_bytes[k], quanta_old[q]);
      bit fits_new = turn_fits(qturn_bytes[k], quanta_new[q]);
      if ((qturn_first[k] < wrap_pick && !fits_old) || (qturn_first[k] > wrap_pick && !fits_new) ||
            (!fits_old && !fits_new))
        tb_error($sformatf(
                 "queue %0d turn at pick %0d sent %0d bytes, quanta %0d then %0d",
                 q,
                 qturn_first[k],
                 qturn_bytes[k],
                 quanta_old[q],
                 quanta_new[q]
                 ));
    end
  end

  check_shares("quantum_rewrite old", turn_first[first_turn], wrap_pick, active, quanta_old,
               groups_old);
  check_shares("quantum_rewrite new", wrap_pick, end_pick, active, quanta_new, groups_new);

  // The filler leaves the pointer on its own group, so on the idle port the
  // first turns come before any wrap and show whether the copy waited for one.
  feed_stop();
  rest_group = (direction > 0) ? 0 : 2;
  filler_q   = rest_group * QUEUES_PER_GROUP;
  wait_drained(200000);
  mac_unlimited[port] = 0;
  mac_rate[port]      = 0;
  for (int i = 0; i < 4; i++) push_raw(1024, 3, 0, 32'd1 << port, filler_q);
  wait_drained(20000);
  idle_pick = sched_queue.size();
  write_shadow(port, quanta_idle, groups_idle);
  u_apb.write(REG_APPLY, 32'd1 << port);
  model.set_quanta(port, quanta_idle, groups_idle);

  // Fill behind a port without credits, then let the MAC drain
  feed_queues(port, active, SCHED_LEN);
  wait_fed(port, active, 5);
  wait_cycles(200);
  if (sched_queue.size() != idle_pick)
    tb_error($sformatf("%0d picks on a port without credits", sched_queue.size() - idle_pick));
  feed_empty          = 0;
  mac_unlimited[port] = 1;
  wait_picks(250);
  end_pick = done_picks();
  group_turns(idle_pick);
  $display("quantum_rewrite: idle apply, first group served %0d after group %0d", turn_group[0],
           rest_group);
  for (int k = 0; k < turn_group.size() - 1; k++)
    if (!turn_fits(turn_bytes[k], groups_idle[turn_group[k]]))
      tb_error($sformatf(
               "idle apply: group %0d turn at pick %0d sent %0d bytes, quantum %0d",
               turn_group[k],
               turn_first[k],
               turn_bytes[k],
               groups_idle[turn_group[k]]
               ));
  foreach (groups[i]) begin
    queue_turns(groups[i], idle_pick);
    for (int k = 0; k < qturn_queue.size() - 1; k++)
    if (!turn_fits(qturn_bytes[k], quanta_idle[qturn_queue[k]]))
      tb_error($sformatf(
               "idle apply: queue %0d turn at pick %0d sent %0d bytes, quantum %0d",
               qturn_queue[k],
               qturn_first[k],
               qturn_bytes[k],
               quanta_idle[qturn_queue[k]]
               ));
  end
  check_shares("quantum_rewrite idle", idle_pick, end_pick, active, quanta_idle, groups_idle);

  feed_stop();
  wait_drained(200000);
endtask

// ============================================================================
// Network control arriving in mid-round
// ============================================================================
task automatic test_nc_preempt();
  int port = 17;
  int active[] = '{0, 1, 2, 3, 4, 5};
  int groups[] = '{0, 1, 2};
  int quanta[], group_quanta[];
  int settle_pick, end_pick;
  int nc_sent = 0;
  int nc_seen = 0;
  int worst_lag = 0;
  int bursts = 4;
  int burst_len = 12;

  watchdog_limit = cycle + 400000;
  fill_quanta(quanta, group_quanta, '{4500, 9000, 6000, 3000, 9000, 12000}, '{18000, 9000, 12000});
  program_quanta(port, quanta, group_quanta);
  model.set_quanta(port, quanta, group_quanta);

  // A paced MAC keeps both packet contexts of the port busy
  set_mac_line_rates(4);
  sched_port = port;
  feed_queues(port, active, SCHED_LEN);
  wait_fed(port, active, 4);
  wait_cycles(1000);
  settle_pick = sched_queue.size();
  feed_empty  = 0;

  // Each burst lands a few picks into the turn of a different group
  for (int b = 0; b < bursts; b++) begin
    int g = groups[b%groups.size()];
    int depth = 0;
    while (depth < b + 1) begin
      @(posedge clk);
      depth = 0;
      for (int i = sched_queue.size() - 1; i >= 0; i--) begin
        if (sched_queue[i] == NC_QUEUE) continue;
        if (group_of_queue(sched_queue[i]) != g) break;
        depth++;
      end
    end
    wait_cycles(8 + 10 * b);
    $display("nc_preempt: burst %0d of %0d packets at pick %0d, %0d picks into group %0d", b,
             burst_len, sched_queue.size(), depth, g);
    for (int i = 0; i < burst_len; i++) push_raw(256, 5, 7, 32'd1 << port, NC_QUEUE);
    nc_sent += burst_len;
    wait_picks(60);
  end
  wait_picks(150);
  end_pick = done_picks();

  // DRR packets that left after a network-control packet was appended and before it left
  for (int i = settle_pick; i < end_pick; i++) begin
    int lag = 0;
    if (sched_queue[i] != NC_QUEUE) continue;
    nc_seen++;
    if (sched_len[i] != 256)
      tb_error($sformatf("network-control pick %0d of %0d bytes", i, sched_len[i]));
    for (int j = i - 1; j >= settle_pick && sched_start[j] > sched_append[i]; j--)
    if (sched_queue[j] != NC_QUEUE) lag++;
    if (lag > worst_lag) worst_lag = lag;
    if (lag > SCHED_NC_LAG)
      tb_error(
          $sformatf(
          "network control appended at cycle %0d left after %0d DRR packets", sched_append[i], lag
          ));
  end
  $display("nc_preempt: %0d of %0d network-control packets left, at most %0d DRR packets ahead",
           nc_seen, nc_sent, worst_lag);
  if (nc_seen != nc_sent) tb_error("network-control packets missing");

  // Deficits untouched: every turn, the interrupted ones too, fits its quantum
  group_turns(settle_pick);
  for (int k = 1; k < turn_group.size() - 1; k++)
    if (!turn_fits(turn_bytes[k], group_quanta[turn_group[k]]))
      tb_error($sformatf(
               "group %0d turn at pick %0d sent %0d bytes, quantum %0d",
               turn_group[k],
               turn_first[k],
               turn_bytes[k],
               group_quanta[turn_group[k]]
               ));
  foreach (groups[i]) begin
    queue_turns(groups[i], settle_pick);
    for (int k = 1; k < qturn_queue.size() - 1; k++)
    if (!turn_fits(qturn_bytes[k], quanta[qturn_queue[k]]))
      tb_error($sformatf(
               "queue %0d turn at pick %0d sent %0d bytes, quantum %0d",
               qturn_queue[k],
               qturn_first[k],
               qturn_bytes[k],
               quanta[qturn_queue[k]]
               ));
  end
  $display("nc_preempt: %0d group turns checked", turn_group.size() - 2);
  check_shares("nc_preempt", turn_first[1], end_pick, active, quanta, group_quanta);

  feed_stop();
  wait_drained(200000);
endtask

// ============================================================================
// A group with one backlogged queue beside a group with two
// ============================================================================
task automatic test_single_queue_group();
  int port = 16;
  int active    [] = '{0, 2, 3};
  int quanta[], group_quanta[];
  int settle_pick, end_pick;
  longint bytes_lone = 0;
  longint total = 0;
  longint share;

  watchdog_limit = cycle + 400000;
  fill_quanta(quanta, group_quanta, '{3000, 40000, 4000, 8000}, '{20000, 10000});
  program_quanta(port, quanta, group_quanta);
  model.set_quanta(port, quanta, group_quanta);

  set_mac_unlimited();
  sched_port = port;
  feed_queues(port, active, 0);
  wait_fed(port, active, 3);
  wait_cycles(1000);
  settle_pick = sched_queue.size();
  feed_empty  = 0;
  wait_cycles(60000);
  end_pick = done_picks();

  for (int i = settle_pick; i < end_pick; i++) begin
    total += sched_len[i];
    if (sched_queue[i] == 0) bytes_lone += sched_len[i];
  end
  share = total * group_quanta[0] / (group_quanta[0] + group_quanta[1]);
  $display("single_queue_group: lone queue 0 sent %0d of %0d bytes, group share %0d", bytes_lone,
           total, share);
  if (bytes_lone - share > group_quanta[0] + SCHED_FRAME ||
        share - bytes_lone > group_quanta[0] + SCHED_FRAME)
    tb_error($sformatf("lone queue off its group share by %0d bytes", bytes_lone - share));
  check_shares("single_queue_group", settle_pick, end_pick, active, quanta, group_quanta);

  feed_stop();
  wait_drained(200000);
endtask

// ============================================================================
// Quanta below one frame
// ============================================================================
task automatic test_small_quanta();
  int port = 16;
  int active    [] = '{0, 1, 2, 3};
  int quanta[], group_quanta[];
  int settle_pick, end_pick;
  longint last_seen [QUEUES_PER_PORT];
  longint gap_max   [QUEUES_PER_PORT];
  int     jumbo = 0;

  watchdog_limit = cycle + 400000;
  fill_quanta(quanta, group_quanta, '{1000, 3000, 3000, 1000}, '{1000, 3000});
  program_quanta(port, quanta, group_quanta);
  model.set_quanta(port, quanta, group_quanta);

  set_mac_unlimited();
  sched_port = port;
  feed_queues(port, active, 0);
  wait_fed(port, active, 3);
  wait_cycles(500);
  settle_pick = sched_queue.size();
  feed_empty  = 0;
  wait_cycles(80000);
  end_pick = done_picks();

  // Service gaps of every queue over the window
  foreach (active[k]) last_seen[active[k]] = sched_start[settle_pick];
  for (int i = settle_pick; i < end_pick; i++) begin
    int q = sched_queue[i];
    if (sched_start[i] - last_seen[q] > gap_max[q]) gap_max[q] = sched_start[i] - last_seen[q];
    last_seen[q] = sched_start[i];
    if (sched_len[i] == 9000) jumbo++;
  end
  foreach (active[k]) begin
    int q = active[k];
    if (sched_start[end_pick-1] - last_seen[q] > gap_max[q])
      gap_max[q] = sched_start[end_pick-1] - last_seen[q];
    $display("small_quanta: queue %0d quantum %0d, longest wait %0d cycles", q, quanta[q],
             gap_max[q]);
    if (gap_max[q] > 5000)
      tb_error($sformatf("queue %0d waited %0d cycles for a pick", q, gap_max[q]));
  end
  $display("small_quanta: %0d picks, %0d of 9000 bytes", end_pick - settle_pick, jumbo);
  if (jumbo == 0 || jumbo == end_pick - settle_pick) tb_error("frame lengths were not mixed");
  check_shares("small_quanta", settle_pick, end_pick, active, quanta, group_quanta);

  feed_stop();
  wait_drained(200000);
endtask

// ============================================================================
// Full load with every port backlogged
// ============================================================================
localparam int LOAD_QUEUES = 3;
localparam real LOAD_OFFERED = 1.1;
localparam int BACKLOG_FLOOR = 16;

// Fewest packets queued on each port while the watch is on
bit backlog_watch;
int backlog_min   [NUM_PORTS];

always @(posedge clk) begin
  if (rst_n && backlog_watch) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int held = 0;
      for (int q = 0; q < QUEUES_PER_PORT; q++) held += model.queues[p*QUEUES_PER_PORT+q].size();
      if (backlog_min[p] < 0 || held < backlog_min[p]) backlog_min[p] = held;
    end
  end
end

// 64-byte unicast at 110% of line rate on every port, spread over lossy
// queues 0 to 2, so every port sends from a standing backlog and dynamic
// thresholds drop the excess once the pool fills
task automatic test_line_rate_backlog(longint window);
  longint c0;
  longint b0          [MAX_PORTS];
  int     misses = 0;
  int     starved = 0;

  watchdog_limit = cycle + window + 400000;
  set_mac_line_rates(1);
  for (int p = 0; p < NUM_PORTS; p++) begin
    gen_on[p]         = 1;
    gen_rate[p]       = longint'(LOAD_OFFERED * line_rate(p));
    gen_len[p]        = 64;
    gen_prio[p]       = 0;
    gen_dest_mode[p]  = DEST_SAME;
    gen_queue[p]      = 0;
    gen_queue_span[p] = LOAD_QUEUES;
    gen_queue_step[p] = p;
  end
  wait_cycles(10000);

  foreach (backlog_min[p]) backlog_min[p] = -1;
  backlog_watch = 1;
  c0 = cycle;
  for (int p = 0; p < NUM_PORTS; p++) b0[p] = mac_wire_bytes[p];
  wait_cycles(window);
  backlog_watch = 0;

  for (int p = 0; p < NUM_PORTS; p++) begin
    real expected = real'(line_rate(p)) / RATE_ONE * real'(cycle - c0);
    real ratio = real'(mac_wire_bytes[p] - b0[p]) / expected;
    $display("line_rate_backlog: port %0d at %.4f of line rate, at least %0d packets queued", p,
             ratio, backlog_min[p]);
    if (ratio < 0.995 || ratio > 1.005) misses++;
    if (backlog_min[p] < BACKLOG_FLOOR) starved++;
  end
  $display("line_rate_backlog: %0d packets dropped since the start", model.n_drops);
  if (misses != 0) tb_error($sformatf("%0d ports off line rate by more than 0.5%%", misses));
  if (starved != 0)
    tb_error($sformatf("%0d ports held fewer than %0d packets in the window", starved, BACKLOG_FLOOR
             ));
  if (model.n_lossless_drops != 0) tb_error("lossless drops without lossless traffic");
  stop_generators();
  wait_drained(400000);
endtask

// ============================================================================
// Calendar with adjacent slots of one port
// ============================================================================
bit     cal_watch;
longint cal_picks [NUM_PORTS];

always @(posedge clk) begin
  if (rst_n && cal_watch && m_deq_valid && m_deq_ready && m_deq_first) cal_picks[m_deq_port]++;
end

task automatic program_calendar(int slots[]);
  foreach (slots[s]) u_apb.write(REG_CAL_SLOT + 16'(s * 4), slots[s]);
  u_apb.write(REG_CAL_LEN, slots.size());
endtask

// Queues 0 to 3 of every calendar port are filled behind stalled MACs, in
// proportion to the port's slots, then every MAC is released at once. The
// picks of each port are counted while every port is still backlogged.
task automatic calendar_phase(string name, int slots[], int depth, longint window);
  int     count     [NUM_PORTS];
  int     ports = 0;
  int     off = 0;
  longint total = 0;

  foreach (slots[s]) count[slots[s]]++;
  foreach (count[p]) if (count[p] != 0) ports++;
  program_calendar(slots);

  for (int p = 0; p < MAX_PORTS; p++) mac_rate[p] = 0;
  for (int p = 0; p < NUM_PORTS; p++) mac_unlimited[p] = 0;
  for (int p = 0; p < NUM_PORTS; p++)
    for (int i = 0; i < depth * count[p]; i++)
      for (int q = 0; q < 4; q++) push_raw(64, p, 0, 32'd1 << p, q);
  while (raw_q.size() != 0 || s_enq_valid) @(posedge clk);
  wait_cycles(200);

  set_mac_unlimited();
  wait_cycles(200);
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
    if (count[p] == 0 && cal_picks[p] == 0) continue;
    $display("%s: port %0d with %0d of %0d slots took %.4f of %0d picks, expected %.4f", name, p,
             count[p], slots.size(), share, total, expected);
    if (share < expected - 0.01 || share > expected + 0.01) off++;
    if (count[p] != 0 && backlog_min[p] < 1)
      tb_error($sformatf("%s: port %0d ran empty in the window", name, p));
  end
  if (off != 0) tb_error($sformatf("%s: %0d ports off their calendar share", name, off));
  if (total < window / 2)
    tb_error($sformatf("%s: only %0d picks in %0d cycles", name, total, window));
  wait_drained(200000);
endtask

task automatic test_calendar_adjacent();
  int spread [] = new[16];
  int example[] = new[8];

  watchdog_limit = cycle + 600000;
  if (NUM_PORTS < 15) begin
    tb_error("the calendar test needs 15 ports");
    return;
  end

  // Port 0 in slots 0 and 1, ports 1 to 14 in one slot each
  spread[0] = 0;
  foreach (spread[s]) if (s > 0) spread[s] = s - 1;
  calendar_phase("calendar_adjacent 16 slots", spread, 60, 3000);

  // Port 0 in slots 0 and 1, ports 1 to 6 in slots 2 to 7
  example[0] = 0;
  foreach (example[s]) if (s > 0) example[s] = s - 1;
  calendar_phase("calendar_adjacent 8 slots", example, 100, 2500);
endtask

// ============================================================================
// Network control against one DRR queue, both backlogged
// ============================================================================
localparam int STRICT_LEN = 2048;
localparam int STRICT_WAITING = 5;
localparam int PORT_CONTEXTS = 2;

// Fewest packets waiting in each fed queue while the watch is on
bit strict_watch;
int strict_min   [QUEUES_PER_PORT];

always @(posedge clk) begin
  if (rst_n && strict_watch && feed_port >= 0)
    foreach (feed_on[q]) begin
      automatic int held = model.queues[feed_port*QUEUES_PER_PORT+q].size();
      if (feed_on[q] && held < strict_min[q]) strict_min[q] = held;
    end
end

// A DRR packet may start after a network-control packet's last grant only
// if one of the port's two packet contexts held it before the append was seen.
task automatic test_nc_strict(longint window);
  int     port = 0;
  int     fed            [] = '{0, NC_QUEUE};
  int     nc_starts = 0;
  int     drr_starts = 0;
  int     worst_lag = 0;
  int     late = 0;
  int     end_pick;
  longint start;
  longint bytes;
  real    ratio;

  watchdog_limit = cycle + window + 400000;
  set_mac_line_rates(1);
  sched_port = port;
  feed_depth = STRICT_WAITING + 3;
  feed_prios = 3;
  start      = cycle;
  feed_queues(port, fed, STRICT_LEN);
  wait_fed(port, fed, feed_depth - 1);
  foreach (strict_min[q]) strict_min[q] = 1 << 30;
  strict_watch = 1;
  wait_cycles(window - (cycle - start));
  strict_watch = 0;
  bytes        = mac_wire_bytes[port];
  end_pick     = done_picks();

  // DRR starts between each network-control last grant and start
  for (int i = 0; i < end_pick; i++) begin
    int lag = 0;
    if (sched_queue[i] != NC_QUEUE) begin
      drr_starts++;
      continue;
    end
    nc_starts++;
    for (int j = i - 1; j >= 0 && sched_start[j] > sched_append[i]; j--)
    if (sched_queue[j] != NC_QUEUE) lag++;
    if (lag > worst_lag) worst_lag = lag;
    if (lag > PORT_CONTEXTS) begin
      late++;
      if (late <= 5)
        tb_error($sformatf(
                 "control packet with last grant %0d started at %0d behind %0d DRR starts",
                 sched_append[i],
                 sched_start[i],
                 lag
                 ));
    end
  end
  ratio = real'(bytes) / (real'(line_rate(port)) / RATE_ONE * real'(cycle - start));
  $display("nc_strict: port %0d over %0d cycles: %0d network-control and %0d DRR packets started",
           port, cycle - start, nc_starts, drr_starts);
  $display(
      "nc_strict: at most %0d DRR starts behind a network-control packet (limit %0d), %0d over",
      worst_lag, PORT_CONTEXTS, late);
  $display("nc_strict: port at %.4f of line rate, fewest waiting %0d (DRR) and %0d (control)",
           ratio, strict_min[0], strict_min[NC_QUEUE]);
  if (late != 0)
    tb_error(
        $sformatf(
        "%0d network-control packets waited behind more than %0d DRR starts", late, PORT_CONTEXTS));
  if (nc_starts == 0) tb_error("no network-control packet left");
  if (ratio < 0.995) tb_error($sformatf("port %0d at %.4f of line rate", port, ratio));
  if (strict_min[0] < STRICT_WAITING || strict_min[NC_QUEUE] < STRICT_WAITING)
    tb_error($sformatf("a fed queue fell below %0d waiting packets", STRICT_WAITING));

  feed_stop();
  wait_drained(400000);
endtask

// ============================================================================
// Five adjacent calendar slots of one port
// ============================================================================
// Build A: port 0 in slots 0 to 4 of 24, the other ports once each and the
// 25 GbE ports twice, spread. Build B: only 20 slots with 5 for every port
// keep every port within one evaluation in 4 cycles.
task automatic test_calendar_adjacent5();
  int slots[];

  watchdog_limit = cycle + 600000;
  if (BUILD == `RP_BUILD_B) begin
    slots = new[20];
    foreach (slots[s]) slots[s] = (s < 5) ? 0 : 1 + (s - 5) % 3;
    calendar_phase("calendar_adjacent5 20 slots", slots, 60, 3000);
  end else begin
    slots = '{0, 0, 0, 0, 0, 1, 2, 3, 4, 16, 5, 6, 7, 8, 17, 9, 10, 11, 12, 16, 13, 14, 15, 17};
    calendar_phase("calendar_adjacent5 24 slots", slots, 100, 4000);
  end
endtask

// ============================================================================
// Port without a calendar slot
// ============================================================================
// Every slot of one port names the next port while light single-cell traffic
// runs to every port. The port must send nothing until its slots come back.
task automatic test_calendar_slotless();
  int            port = 3 % NUM_PORTS;
  int            other = (port + 1) % NUM_PORTS;
  int            slots                          [$];
  int            sent = 0;
  logic   [31:0] value;
  longint        start;

  watchdog_limit = cycle + 400000;
  u_apb.read(REG_CAL_LEN, value);
  for (int s = 0; s < int'(value); s++) begin
    logic [31:0] slot_port;
    u_apb.read(REG_CAL_SLOT + 16'(s * 4), slot_port);
    if (slot_port == port) slots.push_back(s);
  end
  $display("calendar_slotless: port %0d holds %0d of %0d slots", port, slots.size(), value);
  if (slots.size() == 0) tb_error($sformatf("port %0d has no slot in the reset calendar", port));
  foreach (slots[i]) u_apb.write(REG_CAL_SLOT + 16'(slots[i] * 4), other);
  wait_cycles(8);

  set_mac_line_rates(1);
  for (int p = 0; p < NUM_PORTS; p++) begin
    gen_on[p]        = 1;
    gen_rate[p]      = line_rate(p) / 20;
    gen_len[p]       = 64;
    gen_dest_mode[p] = DEST_SAME;
    gen_queue[p]     = 0;
  end
  start = cycle;
  while (cycle - start < 20000) begin
    @(posedge clk);
    if (m_deq_valid && m_deq_ready && m_deq_port == port) sent++;
  end
  $display("calendar_slotless: %0d packets held for port %0d, %0d cells sent",
           model.queues[port*QUEUES_PER_PORT].size(), port, sent);
  if (sent != 0) tb_error($sformatf("port %0d sent %0d cells without a slot", port, sent));
  if (model.queues[port*QUEUES_PER_PORT].size() == 0)
    tb_error($sformatf("no packet waited for port %0d", port));

  // The restored calendar drains the held packets
  stop_generators();
  foreach (slots[i]) u_apb.write(REG_CAL_SLOT + 16'(slots[i] * 4), port);
  wait_drained(200000);
  expect_idle_buffer("calendar_slotless");
endtask

// ============================================================================
// Single cell behind a long packet with small quanta
// ============================================================================
// With quanta of 256 bytes the single cell waits for the replenishments that
// repay the 4,096-byte packet ahead of it.
task automatic test_small_quanta_wait();
  int port = 0;
  int quanta[], group_quanta[];
  longint long_end = -1;
  longint short_start = -1;

  watchdog_limit = cycle + 400000;
  fill_quanta(quanta, group_quanta, '{256}, '{256});
  program_quanta(port, quanta, group_quanta);
  model.set_quanta(port, quanta, group_quanta);

  push_raw(4096, 1, 0, 32'd1 << port, 0);
  push_raw(64, 1, 0, 32'd1 << port, 0);
  while (short_start < 0 && cycle < watchdog_limit) begin
    @(posedge clk);
    if (m_deq_valid && m_deq_ready && m_deq_port == port) begin
      if (m_deq_first && m_deq_last) short_start = cycle;
      else if (m_deq_last) long_end = cycle;
    end
  end
  $display("small_quanta_wait: single cell left %0d cycles after the long packet",
           short_start - long_end);
  if (long_end < 0) tb_error("the long packet did not leave first");
  wait_drained(200000);
endtask
