// ============================================================================
// tb_qmgr.sv : rp_qmgr unit testbench
// ============================================================================
`include "rp_tm_defs.vh"

module tb_qmgr #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
);

  `include "rp_tm_params.vh"

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam bit SMALL = (NUM_CELLS <= 256);
  localparam int ACTIVE_QUEUES = SMALL ? NUM_QUEUES : 6;
  localparam int MAX_PKT_CELLS = SMALL ? 6 : `RP_MAX_CELLS;
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam int MAX_ERRORS = 20;
  localparam int HA_TIMEOUT = 64;
  localparam int STATUS_SLACK = 2;

  // ==========================================================================
  // Clock, reset and DUT signals
  // ==========================================================================
  logic                            clk;
  logic                            rst_n;

  logic                            s_app_valid;
  logic                            s_app_ready;
  logic [                GQ_W-1:0] s_app_queue;
  logic [                QD_W-1:0] s_app_qd;
  logic [                ID_W-1:0] s_app_tail;

  logic                            m_ltw_valid;
  logic                            m_ltw_ready;
  logic [              CELL_W-1:0] m_ltw_cell;
  logic [                QD_W-1:0] m_ltw_qd;

  logic                            m_ctw_valid;
  logic                            m_ctw_ready;
  logic [              COPY_W-1:0] m_ctw_copy;
  logic [                QD_W-1:0] m_ctw_qd;

  logic                            m_lpf_valid;
  logic                            m_lpf_ready;
  logic [              CELL_W-1:0] m_lpf_cell;
  logic                            m_lpf_rsp_valid;
  logic [              LINK_W-1:0] m_lpf_rsp_data;

  logic                            m_cpf_valid;
  logic                            m_cpf_ready;
  logic [              COPY_W-1:0] m_cpf_copy;
  logic                            m_cpf_rsp_valid;
  logic [                QD_W-1:0] m_cpf_rsp_qd;

  wire                             pick_valid;
  wire  [                GQ_W-1:0] pick_queue;

  logic                            ps_valid;
  logic [                GQ_W-1:0] ps_queue;
  logic [                QD_W-1:0] ps_qd;
  logic                            ps_need_succ;

  logic                            ha_valid;
  logic [                GQ_W-1:0] ha_queue;
  logic [                QD_W-1:0] ha_qd;

  logic                            erp_valid;
  logic [                GQ_W-1:0] erp_queue;
  logic [         `RP_NCELL_W-1:0] erp_cells;
  logic                            erf_valid;
  logic [                GQ_W-1:0] erf_queue;
  logic [               CNT_W-1:0] erf_cells;

  logic                            m_det_valid;
  logic                            m_det_ready;
  logic [                QD_W-1:0] m_det_qd;
  logic [               CNT_W-1:0] m_det_count;

  logic [          NUM_QUEUES-1:0] q_dropmode;
  logic [          NUM_QUEUES-1:0] q_head_valid;
  logic [          NUM_QUEUES-1:0] q_nonempty;
  logic [          NUM_QUEUES-1:0] q_inflight;
  logic [NUM_QUEUES*`RP_LEN_W-1:0] q_head_len;
  logic [          NUM_QUEUES-1:0] q_flush_pending;
  logic [          NUM_QUEUES-1:0] evt_q_flush_drop;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  rp_qmgr #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_dut (
      .*
  );

  // A pick is only let through while the queue shows a head in the same cycle.
  logic            pick_cand_valid;
  logic [GQ_W-1:0] pick_cand_queue;
  assign pick_valid      = pick_cand_valid && q_head_valid[pick_cand_queue];
  assign pick_queue      = pick_cand_queue;

  // Only unicast entries are appended, so the copy channels stay idle.
  assign m_ctw_ready     = 1'b1;
  assign m_cpf_ready     = 1'b1;
  assign m_cpf_rsp_valid = 1'b0;
  assign m_cpf_rsp_qd    = '0;

  // ==========================================================================
  // Transactions
  // ==========================================================================
  class entry;
    logic   [  QD_W-1:0] qd;
    logic   [CELL_W-1:0] id;
    logic   [CELL_W-1:0] tail;
    int                  ncells;
    int                  len;
    int                  writes_due;
    longint              written_cycle;
    bit                  picked;
    bit                  ha_pending;
  endclass

  class link_write;
    logic   [CELL_W-1:0] addr;
    logic   [  QD_W-1:0] qd;
    bit                  optional;
    longint              created;
    entry                target;
  endclass

  class deq_job;
    int     queue;
    entry   picked;
    longint earliest;
    longint deadline;
  endclass

  class release_item;
    int              queue;
    int              cells;
    logic [QD_W-1:0] qd;
    int              count;
  endclass

  // ==========================================================================
  // Testbench state
  // ==========================================================================
  longint                        cycle = 0;
  int                            errors = 0;
  int                            seed;

  logic        [     LINK_W-1:0] link_ram               [    NUM_CELLS];
  logic        [     CELL_W-1:0] cell_pool              [            $];
  entry                          retire_list            [            $];

  entry                          entries                [   NUM_QUEUES] [$];
  bit                            inflight               [   NUM_QUEUES];
  longint                        ha_cycle               [   NUM_QUEUES];
  longint                        quiet_until            [   NUM_QUEUES];
  bit                            dm                     [   NUM_QUEUES];
  bit                            flush_seen             [   NUM_QUEUES];
  bit                            flush_erf              [   NUM_QUEUES];
  bit                            link_ram_set;
  longint                        dm_cycle               [   NUM_QUEUES];
  int                            active                 [ACTIVE_QUEUES];

  entry                          app_entry;
  bit                            pick_was;
  int                            pick_was_queue;
  entry                          pick_was_entry;
  int                            pick_was_left;
  bit                            pick_was_append;

  link_write                     ltw_expect             [            $];
  deq_job                        deq_jobs               [            $];
  release_item                   erp_expect             [            $];
  release_item                   erf_expect             [            $];
  release_item                   det_expect             [            $];

  bit                            rsp_stage_valid;
  logic        [     CELL_W-1:0] rsp_stage_cell;
  logic        [     LINK_W-1:0] rsp_stage_data;
  bit                            rsp_stage_raced;
  logic        [     CELL_W-1:0] rsp_out_cell;
  logic        [     CELL_W-1:0] picked_tail            [   NUM_QUEUES];
  longint                        pf_wait                [   NUM_QUEUES];
  bit                            ltw_was_stalled;
  logic        [CELL_W+QD_W-1:0] ltw_stalled_word;
  bit                            det_was_stalled;
  logic        [ QD_W+CNT_W-1:0] det_stalled_word;

  // knobs
  int                            app_pct;
  int                            pick_pct;
  int                            multi_pct;
  int                            ltw_ready_pct;
  int                            lpf_ready_pct;
  int                            det_ready_pct;
  int                            ha_delay_min;
  int                            ha_delay_max;
  int                            dm_pct;
  int                            queue_depth;
  int                            focus_queue;
  int                            ltw_ready_floor;
  bit                            reuse_held;

  // measurements
  int                            appends_total;
  int                            picks_total;
  int                            ha_total;
  int                            succ_needed;
  int                            same_cycle_pairs;
  int                            only_entry_pairs;
  int                            adjacent_pairs;
  int                            append_then_pick;
  int                            appends_inflight;
  int                            appends_at_advance;
  int                            pick_then_append;
  longint                        fill_cycle             [   NUM_QUEUES];
  int                            raced_prefetches;
  int                            tail_prefetch_appends;
  int                            tail_writes;
  int                            flushes;
  int                            drop_appends;
  int                            drops_owed             [   NUM_QUEUES];
  int                            flush_drop_events;
  int                            status_checks;
  int                            hidden_heads;
  int                            hidden_by_append;
  int                            app_stalled_queue = -1;
  bit                            app_keeps_link;
  int                            links_over_storm;
  longint                        focus_first;
  longint                        focus_last;
  int                            focus_picks;
  longint                        last_pick_cycle        [   NUM_QUEUES];

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_ERRORS) $error("TEST FAILED: %s (cycle %0d)", msg, cycle);
  endfunction

  function automatic int rnd(int limit);
    return (limit <= 1) ? 0 : int'($urandom_range(limit - 1, 0));
  endfunction

  function automatic bit chance(int pct);
    return rnd(100) < pct;
  endfunction

  function automatic int cells_of(int len);
    return (len + `RP_CELL_BYTES - 1) / `RP_CELL_BYTES;
  endfunction

  function automatic int qd_len(logic [QD_W-1:0] qd);
    return int'(qd[QD_LEN_LSB+:`RP_LEN_W]);
  endfunction

  function automatic entry new_entry(int ncells);
    entry e;
    e                           = new();
    e.ncells                    = ncells;
    e.len                       = (ncells - 1) * `RP_CELL_BYTES + 1 + rnd(`RP_CELL_BYTES);
    e.id                        = cell_pool.pop_front();
    e.tail                      = (ncells == 1) ? e.id : cell_pool.pop_front();
    e.qd                        = '0;
    e.qd[QD_MARK_BIT]           = chance(20);
    e.qd[QD_PG_LSB+:`RP_PG_W]   = `RP_PG_W'(rnd(8));
    e.qd[QD_PORT_LSB+:PORT_W]   = PORT_W'(rnd(NUM_PORTS));
    e.qd[QD_LEN_LSB+:`RP_LEN_W] = `RP_LEN_W'(e.len);
    e.qd[QD_ID_LSB+:ID_W]       = ID_W'(e.id);
    e.written_cycle             = -1;
    return e;
  endfunction

  function automatic void retire(entry e);
    retire_list.push_back(e);
  endfunction

  // A prefetch held for a head that was picked since is discarded by the
  // queue, so reuse_held lets its cell go back to the front of the pool at
  // once.
  function automatic bit cell_referenced(logic [CELL_W-1:0] addr);
    foreach (ltw_expect[i]) if (ltw_expect[i].addr == addr) return 1'b1;
    if (rsp_stage_valid && rsp_stage_cell == addr) return 1'b1;
    if (m_lpf_valid && m_lpf_cell == addr && !reuse_held) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int queue_cells(int q);
    int total = 0;
    for (int i = 0; i < entries[q].size(); i++) total += entries[q][i].ncells;
    return total;
  endfunction

  function automatic int total_entries();
    int total = 0;
    for (int q = 0; q < NUM_QUEUES; q++) total += entries[q].size();
    return total;
  endfunction

  function automatic bit busy();
    bit any_inflight = 1'b0;
    int required = 0;
    foreach (ltw_expect[i]) if (!ltw_expect[i].optional) required++;
    for (int q = 0; q < NUM_QUEUES; q++) any_inflight |= inflight[q];
    return s_app_valid || required != 0 || deq_jobs.size() != 0
        || erp_expect.size() != 0 || erf_expect.size() != 0 || det_expect.size() != 0
        || m_ltw_valid || m_lpf_valid || rsp_stage_valid || m_det_valid || any_inflight;
  endfunction

  // ==========================================================================
  // Model reset
  // ==========================================================================
  // Every flushed entry and every drop-mode append gives one drop event
  function automatic int drops_pending();
    int sum = 0;
    for (int q = 0; q < NUM_QUEUES; q++)
    sum += (drops_owed[q] < 0) ? -drops_owed[q] : drops_owed[q];
    return sum;
  endfunction

  function automatic void clear_model();
    cell_pool.delete();
    for (int c = 0; c < NUM_CELLS; c++) cell_pool.push_back(CELL_W'(c));
    cell_pool.shuffle();
    retire_list.delete();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      entries[q].delete();
      inflight[q]        = 1'b0;
      ha_cycle[q]        = -100;
      quiet_until[q]     = 0;
      dm[q]              = 1'b0;
      drops_owed[q]      = 0;
      flush_seen[q]      = 1'b0;
      flush_erf[q]       = 1'b0;
      last_pick_cycle[q] = -100;
      pf_wait[q]         = -100;
      fill_cycle[q]      = -100;
      picked_tail[q]     = '0;
    end
    app_entry = null;
    app_keeps_link = 1'b0;
    pick_was = 1'b0;
    ltw_expect.delete();
    deq_jobs.delete();
    erp_expect.delete();
    erf_expect.delete();
    det_expect.delete();
    rsp_stage_valid = 1'b0;
    ltw_was_stalled = 1'b0;
    det_was_stalled = 1'b0;
  endfunction

  // ==========================================================================
  // Cycle model and drivers
  // ==========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
      $fatal(1, "TEST FAILED: watchdog");
    end
    if (!rst_n) begin
      s_app_valid     <= 1'b0;
      pick_cand_valid <= 1'b0;
      ha_valid        <= 1'b0;
      m_lpf_rsp_valid <= 1'b0;
      m_ltw_ready     <= 1'b0;
      m_lpf_ready     <= 1'b0;
      m_det_ready     <= 1'b0;
      q_dropmode      <= '0;
      clear_model();
      if (!link_ram_set) link_ram_set = 1'b1;
    end else begin
      step();
    end
  end

  always @(posedge clk)
    if (rst_n && (m_ctw_valid || m_cpf_valid))
      fail("copy channel used without copies");

  task automatic step();
    bit          hs_app;
    bit          hs_ltw;
    bit          hs_lpf;
    bit          hs_det;
    entry        e;
    link_write   wr;
    deq_job      job;
    release_item item;
    int          q;
    int          left;
    int          index;
    bit          found;
    bit          expect_valid;
    bit          slack;
    bit          keeps_link;
    bit          link_waiting;

    hs_app = s_app_valid && s_app_ready;
    hs_ltw = m_ltw_valid && m_ltw_ready;
    hs_lpf = m_lpf_valid && m_lpf_ready;
    hs_det = m_det_valid && m_det_ready;

    // ------------------------------------------------------------------------
    // Packet start for the pick of the previous cycle
    // ------------------------------------------------------------------------
    if (pick_was) begin
      if (!ps_valid) fail($sformatf("pick of queue %0d gave no packet start", pick_was_queue));
      else begin
        if (int'(ps_queue) != pick_was_queue || ps_qd != pick_was_entry.qd)
          fail($sformatf(
               "packet start queue %0d qd %h, expected queue %0d qd %h",
               ps_queue,
               ps_qd,
               pick_was_queue,
               pick_was_entry.qd
               ));
        if (ps_need_succ && pick_was_left == 0 && !pick_was_append)
          fail($sformatf("queue %0d asks for a successor after its last entry", pick_was_queue));
        if (ps_need_succ) begin
          succ_needed++;
          inflight[pick_was_queue]  = 1'b1;
          pick_was_entry.ha_pending = 1'b1;
          job                       = new();
          job.queue                 = pick_was_queue;
          job.picked                = pick_was_entry;
          job.earliest              = cycle + ha_delay_min + rnd(ha_delay_max - ha_delay_min + 1);
          job.deadline              = job.earliest + HA_TIMEOUT;
          deq_jobs.push_back(job);
        end
      end
      retire(pick_was_entry);
    end else if (ps_valid) fail("packet start without a pick");

    // ------------------------------------------------------------------------
    // Queue status against the model
    // ------------------------------------------------------------------------
    // A queue may also wait in flight for its own prefetch of the popped
    // head's successor, so status is not checked while that read is open.
    for (int i = 0; i < ACTIVE_QUEUES; i++) begin
      q = active[i];
      if (m_lpf_valid && m_lpf_cell == picked_tail[q]
          || rsp_stage_valid && rsp_stage_cell == picked_tail[q]
          || m_lpf_rsp_valid && rsp_out_cell == picked_tail[q])
        pf_wait[q] = cycle + STATUS_SLACK;
    end
    for (int i = 0; i < ACTIVE_QUEUES; i++) begin
      q = active[i];
      if (dm[q] || cycle < quiet_until[q]) begin
        if (dm[q] && cycle > dm_cycle[q] + 1 && q_head_valid[q])
          fail($sformatf("queue %0d in drop mode shows a valid head", q));
        continue;
      end
      status_checks++;
      slack        = cycle <= ha_cycle[q] + STATUS_SLACK || cycle <= pf_wait[q];
      expect_valid = entries[q].size() != 0 && !inflight[q];
      if (q_nonempty[q] != (entries[q].size() != 0))
        fail($sformatf(
             "queue %0d nonempty %0b with %0d entries", q, q_nonempty[q], entries[q].size()));
      if (q_flush_pending[q]) fail($sformatf("queue %0d flush pending outside drop mode", q));
      if (inflight[q] && !q_inflight[q])
        fail($sformatf("queue %0d awaits its successor but is not in flight", q));
      if (!inflight[q] && q_inflight[q] && !slack)
        fail($sformatf("queue %0d in flight with no successor awaited", q));
      if (q_head_valid[q] && !expect_valid)
        fail($sformatf(
             "queue %0d shows a head with %0d entries, in flight %0b",
             q,
             entries[q].size(),
             inflight[q]
             ));
      if (!q_head_valid[q] && expect_valid && !slack) begin
        // A lone entry is held back while an append to its queue waits for
        // the link write, which the interface allows.
        if (app_stalled_queue == q && entries[q].size() == 1) hidden_by_append++;
        else hidden_heads++;
        if (hidden_heads + hidden_by_append <= 3)
          $display(
              "hidden head: queue %0d holds %0d entries, append stalled last cycle %0b (cycle %0d)",
              q,
              entries[q].size(),
              app_stalled_queue == q,
              cycle
          );
      end
      if (q_head_valid[q] && expect_valid
          && int'(q_head_len[q*`RP_LEN_W+:`RP_LEN_W]) != entries[q][0].len)
        fail($sformatf(
             "queue %0d head length %0d, expected %0d",
             q,
             q_head_len[q*`RP_LEN_W+:`RP_LEN_W],
             entries[q][0].len
             ));
    end

    app_stalled_queue = (s_app_valid && !s_app_ready) ? int'(s_app_queue) : -1;

    // ------------------------------------------------------------------------
    // Head advance driven last cycle
    // ------------------------------------------------------------------------
    if (ha_valid) begin
      inflight[ha_queue] = 1'b0;
      ha_cycle[ha_queue] = cycle;
    end

    // ------------------------------------------------------------------------
    // Pick, then append, in one cycle
    // ------------------------------------------------------------------------
    pick_was = 1'b0;
    if (pick_valid) begin
      q = int'(pick_queue);
      if (entries[q].size() == 0) fail($sformatf("testbench picked empty queue %0d", q));
      else begin
        e = entries[q].pop_front();
        e.picked = 1'b1;
        picks_total++;
        item       = new();
        item.queue = q;
        item.cells = e.ncells;
        erp_expect.push_back(item);
        pick_was        = 1'b1;
        pick_was_queue  = q;
        pick_was_entry  = e;
        picked_tail[q]  = e.tail;
        pick_was_left   = entries[q].size();
        pick_was_append = hs_app && int'(s_app_queue) == q;
        if (cycle == last_pick_cycle[q] + 1) adjacent_pairs++;
        if (cycle == fill_cycle[q] + 1) append_then_pick++;
        last_pick_cycle[q] = cycle;
        if (q == focus_queue) begin
          if (focus_picks == 0) focus_first = cycle;
          focus_last = cycle;
          focus_picks++;
        end
      end
    end

    if (hs_app) begin
      q = int'(s_app_queue);
      e = app_entry;
      app_entry = null;
      appends_total++;
      keeps_link = app_keeps_link;
      app_keeps_link = 1'b0;
      if (dm[q] && keeps_link) links_over_storm++;
      if (dm[q] && !keeps_link) begin
        drop_appends++;
        drops_owed[q]++;
        item       = new();
        item.queue = q;
        item.cells = e.ncells;
        item.qd    = e.qd;
        item.count = 1;
        det_expect.push_back(item);
        erf_expect.push_back(item);
        retire(e);
      end else begin
        left = entries[q].size();
        if (left == 0 && !(pick_was && pick_was_queue == q)) fill_cycle[q] = cycle;
        if (cycle == last_pick_cycle[q] + 1) pick_then_append++;
        if (inflight[q]) appends_inflight++;
        if (ha_valid && int'(ha_queue) == q) appends_at_advance++;
        if (pick_was && pick_was_queue == q) begin
          same_cycle_pairs++;
          if (left == 0) only_entry_pairs++;
        end
        if (left != 0 || (pick_was && pick_was_queue == q)) begin
          wr          = new();
          wr.target   = (left != 0) ? entries[q][$] : pick_was_entry;
          wr.addr     = wr.target.tail;
          wr.qd       = e.qd;
          wr.optional = (left == 0);
          wr.created  = cycle;
          wr.target.writes_due++;
          ltw_expect.push_back(wr);
        end
        if (left != 0 && (m_lpf_valid && m_lpf_cell == entries[q][$].tail
                          || rsp_stage_valid && rsp_stage_cell == entries[q][$].tail))
          tail_prefetch_appends++;
        entries[q].push_back(e);
      end
    end

    // ------------------------------------------------------------------------
    // Link RAM: prefetch response, then writes
    // ------------------------------------------------------------------------
    m_lpf_rsp_valid <= rsp_stage_valid;
    m_lpf_rsp_data  <= rsp_stage_data;
    rsp_out_cell = rsp_stage_cell;
    if (rsp_stage_valid && (rsp_stage_raced || hs_ltw && m_ltw_cell == rsp_stage_cell))
      raced_prefetches++;
    rsp_stage_valid = hs_lpf;
    if (hs_lpf) begin
      rsp_stage_cell  = m_lpf_cell;
      rsp_stage_data  = link_ram[m_lpf_cell];
      rsp_stage_raced = hs_ltw && m_ltw_cell == m_lpf_cell;
      foreach (ltw_expect[i]) if (ltw_expect[i].addr == m_lpf_cell) rsp_stage_raced = 1'b1;
    end

    if (ltw_expect.size() != 0 && ltw_expect[0].optional && !m_ltw_valid
        && cycle > ltw_expect[0].created + 16) begin
      ltw_expect[0].target.writes_due--;
      void'(ltw_expect.pop_front());
    end

    if (ltw_was_stalled && (!m_ltw_valid || {m_ltw_cell, m_ltw_qd} != ltw_stalled_word))
      fail("tail link write changed before it was taken");
    ltw_was_stalled  = m_ltw_valid && !m_ltw_ready;
    ltw_stalled_word = {m_ltw_cell, m_ltw_qd};
    if (hs_ltw) begin
      tail_writes++;
      link_ram[m_ltw_cell] = m_ltw_qd;
      found = 1'b0;
      while (ltw_expect.size() != 0 && !found) begin
        wr = ltw_expect[0];
        if (wr.addr == m_ltw_cell && wr.qd == m_ltw_qd) found = 1'b1;
        else if (wr.optional) begin
          wr.target.writes_due--;
          void'(ltw_expect.pop_front());
        end else break;
      end
      if (!found)
        fail($sformatf(
             "tail link write of cell %0d qd %h, expected cell %0d qd %h",
             m_ltw_cell,
             m_ltw_qd,
             ltw_expect.size() ? ltw_expect[0].addr : 0,
             ltw_expect.size() ? ltw_expect[0].qd : 0
             ));
      else begin
        wr = ltw_expect.pop_front();
        wr.target.writes_due--;
        wr.target.written_cycle = cycle;
      end
    end

    // ------------------------------------------------------------------------
    // Releases and detaches
    // ------------------------------------------------------------------------
    if (erp_valid) begin
      if (erp_expect.size() == 0) fail("pick release without a pick");
      else begin
        item = erp_expect.pop_front();
        if (int'(erp_queue) != item.queue || int'(erp_cells) != item.cells)
          fail($sformatf(
               "pick release queue %0d cells %0d, expected %0d and %0d",
               erp_queue,
               erp_cells,
               item.queue,
               item.cells
               ));
      end
    end

    if (erf_valid) begin
      index = -1;
      for (int i = 0; i < erf_expect.size(); i++)
      if (index < 0 && erf_expect[i].queue == int'(erf_queue)
            && erf_expect[i].cells == int'(erf_cells))
        index = i;
      if (index >= 0) erf_expect.delete(index);
      // A flush may report its release before the detached list is taken.
      q = int'(erf_queue);
      if (index < 0 && dm[q] && !flush_seen[q] && !flush_erf[q] && int'(erf_cells) == queue_cells(
              q
          )) begin
        flush_erf[q] = 1'b1;
        index        = 0;
      end
      if (index < 0)
        fail($sformatf(
             {
               "flush release queue %0d cells %0d not expected (drop mode %0b, flushed %0b, ",
               "%0d entries of %0d cells, %0d releases due)"
             },
             erf_queue,
             erf_cells,
             dm[q],
             flush_seen[q],
             entries[q].size(),
             queue_cells(
                 q
             ),
             erf_expect.size()
             ));
    end

    if (det_was_stalled && (!m_det_valid || {m_det_qd, m_det_count} != det_stalled_word))
      fail("detached list changed before it was taken");
    det_was_stalled  = m_det_valid && !m_det_ready;
    det_stalled_word = {m_det_qd, m_det_count};
    if (hs_det) begin
      index = -1;
      for (int i = 0; i < det_expect.size(); i++)
      if (index < 0 && det_expect[i].qd == m_det_qd && det_expect[i].count == int'(m_det_count))
        index = i;
      found = index >= 0;
      if (found) det_expect.delete(index);
      for (int k = 0; k < NUM_QUEUES && !found; k++)
      if (dm[k] && !flush_seen[k] && entries[k].size() != 0 && !inflight[k]
            && entries[k][0].qd == m_det_qd && entries[k].size() == int'(m_det_count)) begin
        found         = 1'b1;
        flush_seen[k] = 1'b1;
        flushes++;
        item       = new();
        item.queue = k;
        item.cells = queue_cells(k);
        drops_owed[k] += entries[k].size();
        for (int i = 0; i < entries[k].size(); i++) retire(entries[k][i]);
        if (!flush_erf[k]) erf_expect.push_back(item);
        entries[k].delete();
      end
      if (!found)
        fail($sformatf("detached list qd %h count %0d not expected", m_det_qd, m_det_count));
    end
    flush_drop_events += $countones(evt_q_flush_drop);
    // Drop events of a flush may start before the detached list is taken
    for (int k = 0; k < NUM_QUEUES; k++) if (evt_q_flush_drop[k]) drops_owed[k]--;

    // ------------------------------------------------------------------------
    // Ideal dequeue: head advances read from the link RAM
    // ------------------------------------------------------------------------
    ha_valid <= 1'b0;
    index = -1;
    for (int i = 0; i < deq_jobs.size(); i++)
      if (index < 0 && cycle >= deq_jobs[i].earliest
          && (deq_jobs[i].picked.writes_due == 0 || cycle >= deq_jobs[i].deadline)
          && deq_jobs[i].picked.written_cycle < cycle)
        index = i;
    if (index >= 0) begin
      job = deq_jobs[index];
      ha_valid <= 1'b1;
      ha_queue <= GQ_W'(job.queue);
      ha_qd    <= link_ram[job.picked.tail];
      job.picked.ha_pending = 1'b0;
      ha_total++;
      deq_jobs.delete(index);
    end

    // ------------------------------------------------------------------------
    // Return cells no longer referenced
    // ------------------------------------------------------------------------
    for (int i = retire_list.size() - 1; i >= 0; i--) begin
      e = retire_list[i];
      if (!e.ha_pending && e.writes_due == 0 && !cell_referenced(e.tail)) begin
        if (reuse_held) begin
          cell_pool.push_front(e.id);
          if (e.ncells != 1) cell_pool.push_front(e.tail);
        end else begin
          cell_pool.push_back(e.id);
          if (e.ncells != 1) cell_pool.push_back(e.tail);
        end
        retire_list.delete(i);
      end
    end

    // ------------------------------------------------------------------------
    // Drop mode changes
    // ------------------------------------------------------------------------
    // A storm may come while an append to its queue waits for its link
    // write. That append still links, and the flush waits for it.
    if (chance(dm_pct) || dm_pct == 0) begin
      q = active[rnd(ACTIVE_QUEUES)];
      link_waiting = s_app_valid && !hs_app && int'(s_app_queue) == q && !dm[q];
      if (!(s_app_valid && !hs_app && int'(s_app_queue) == q && !link_waiting)
          && !(pick_valid && int'(pick_queue) == q)) begin
        if (!dm[q] && dm_pct != 0 && entries[q].size() != 0 && cycle >= quiet_until[q]) begin
          app_keeps_link = link_waiting;
          dm[q]          = 1'b1;
          flush_seen[q]  = 1'b0;
          flush_erf[q]   = 1'b0;
          dm_cycle[q]    = cycle;
          q_dropmode[q] <= 1'b1;
        end else if (dm[q] && flush_seen[q] && !q_flush_pending[q] && cycle > dm_cycle[q] + 8
                     && !link_waiting && !(s_app_valid && !hs_app && int'(s_app_queue) == q)) begin
          dm[q]          = 1'b0;
          quiet_until[q] = cycle + 3;
          q_dropmode[q] <= 1'b0;
          if (entries[q].size() != 0) fail($sformatf("queue %0d kept entries over a flush", q));
        end
      end
    end

    // ------------------------------------------------------------------------
    // Picks, following the head status of this cycle
    // ------------------------------------------------------------------------
    pick_cand_valid <= 1'b0;
    if (chance(pick_pct)) begin
      int start = rnd(ACTIVE_QUEUES);
      for (int k = 0; k < ACTIVE_QUEUES; k++) begin
        q = active[(start+k)%ACTIVE_QUEUES];
        if (focus_queue >= 0) q = focus_queue;
        if (!dm[q] && entries[q].size() != 0) begin
          pick_cand_valid <= 1'b1;
          pick_cand_queue <= GQ_W'(q);
          break;
        end
      end
    end

    // ------------------------------------------------------------------------
    // Appends
    // ------------------------------------------------------------------------
    if (!s_app_valid || hs_app) begin
      s_app_valid <= 1'b0;
      if (chance(app_pct) && cell_pool.size() >= 2 + NUM_CELLS / 8) begin
        q = (focus_queue >= 0) ? focus_queue : active[rnd(ACTIVE_QUEUES)];
        if (!(dm[q] && cycle < dm_cycle[q] + 3) && cycle >= quiet_until[q]
            && (entries[q].size() < queue_depth || dm[q])) begin
          app_entry = new_entry(chance(multi_pct) ? 2 + rnd(MAX_PKT_CELLS - 1) : 1);
          s_app_valid <= 1'b1;
          s_app_queue <= GQ_W'(q);
          s_app_qd    <= app_entry.qd;
          s_app_tail  <= ID_W'(app_entry.tail);
        end
      end
    end

    m_ltw_ready <= chance(ltw_ready_pct);
    m_lpf_ready <= chance(lpf_ready_pct);
    m_det_ready <= chance(det_ready_pct);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic set_knobs(int app, int pick, int multi, int ready, int dmode);
    app_pct       = app;
    pick_pct      = pick;
    multi_pct     = multi;
    ltw_ready_pct = (ready > ltw_ready_floor) ? ready : ltw_ready_floor;
    lpf_ready_pct = ready;
    det_ready_pct = ready;
    ha_delay_min  = 2;
    ha_delay_max  = 12;
    dm_pct        = dmode;
    queue_depth   = SMALL ? 6 : 12;
    focus_queue   = -1;
  endtask

  // Stop appends and drop mode, keep picking until every queue is empty.
  task automatic drain(string label);
    int guard = 0;
    app_pct = 0;
    dm_pct  = 0;
    while ((total_entries() != 0 || busy() || drops_pending() != 0) && guard < 100000) begin
      @(negedge clk);
      guard++;
    end
    wait_cycles(8);
    if (drops_pending() != 0)
      fail($sformatf("%s: drop events off by %0d from the flushed entries", label, drops_pending()
           ));
    if (total_entries() != 0 || busy())
      fail($sformatf(
           "%s: %0d entries left, links %0d, jobs %0d, erp %0d, erf %0d, det %0d",
           label,
           total_entries(),
           ltw_expect.size(),
           deq_jobs.size(),
           erp_expect.size(),
           erf_expect.size(),
           det_expect.size()
           ));
    for (int q = 0; q < NUM_QUEUES; q++)
      if (q_nonempty[q] || q_head_valid[q] || q_inflight[q])
        fail($sformatf("%s: queue %0d status not idle", label, q));
    $display("drained (%s) at cycle %0d", label, cycle);
  endtask

  // Fill one queue with single-cell packets, then pick it as fast as its head
  // status allows, so every successor comes from the link RAM.
  task automatic pick_rate(int count);
    longint interval_x100;
    set_knobs(100, 0, 0, 100, 0);
    ha_delay_min = 3;
    ha_delay_max = 3;
    focus_queue  = active[0];
    queue_depth  = count;
    while (entries[focus_queue].size() < count) @(negedge clk);
    app_pct = 0;
    wait_cycles(8);
    focus_picks = 0;
    pick_pct    = 100;
    while (entries[focus_queue].size() != 0) @(negedge clk);
    interval_x100 = (focus_last - focus_first) * 100 / (focus_picks - 1);
    $display("backlogged queue: %0d picks, mean interval %0d.%02d cycles", focus_picks,
             interval_x100 / 100, interval_x100 % 100);
    if (interval_x100 > 500)
      fail($sformatf(
           "backlogged queue picked every %0d.%02d cycles, bound 5",
           interval_x100 / 100,
           interval_x100 % 100
           ));
    focus_queue = -1;
    drain("pick rate");
  endtask

  initial begin
    int races_before;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("ltw_ready=%d", ltw_ready_floor)) ltw_ready_floor = 0;
    for (int i = 0; i < ACTIVE_QUEUES; i++)
    active[i] = SMALL ? i : (i == 0 ? NUM_QUEUES - 1 : rnd(NUM_QUEUES));
    focus_queue = -1;
    set_knobs(0, 0, 0, 100, 0);
    for (int c = 0; c < NUM_CELLS; c++) link_ram[c] = LINK_W'({$urandom, $urandom});
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;

    // single-cell packets on one queue
    pick_rate(SMALL ? NUM_CELLS - 8 : 400);

    // random appends and picks
    set_knobs(60, 60, 30, 100, 0);
    wait_cycles(4000);
    drain("full readiness");
    for (int round = 0; round < 4; round++) begin
      set_knobs(50 + 10 * round, 40 + 15 * round, 20 + 20 * round, 60 + 10 * round, 0);
      wait_cycles(5000);
      drain($sformatf("stall round %0d", round));
    end

    // appends and picks meeting on one queue
    set_knobs(90, 90, 50, 70, 0);
    focus_queue = active[1];
    queue_depth = 2;
    wait_cycles(5000);
    queue_depth = 1;
    wait_cycles(3000);
    focus_queue = -1;
    drain("one queue");

    // Prefetches held for heads already picked, with their cells used again
    set_knobs(90, 90, 0, 100, 0);
    lpf_ready_pct = 10;
    reuse_held    = 1'b1;
    races_before  = raced_prefetches;
    wait_cycles(SMALL ? 8000 : 20000);
    reuse_held = 1'b0;
    drain("held prefetches");
    $display("prefetches raced by a tail write with their cells used again %0d",
             raced_prefetches - races_before);
    if (raced_prefetches == races_before)
      fail("no prefetch met a tail link write of its word while in flight");

    // drop mode
    set_knobs(60, 50, 30, 75, 3);
    wait_cycles(10000);
    drain("drop mode");

    // reset in mid-traffic
    set_knobs(60, 60, 30, 80, 2);
    wait_cycles(1500);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    set_knobs(60, 60, 30, 80, 0);
    wait_cycles(3000);
    drain("after reset");

    $display("appends %0d picks %0d head advances %0d successor requests %0d tail writes %0d",
             appends_total, picks_total, ha_total, succ_needed, tail_writes);
    $display("same-cycle pairs %0d only-entry pairs %0d back-to-back picks %0d", same_cycle_pairs,
             only_entry_pairs, adjacent_pairs);
    $display("pick right after an append to an empty queue %0d, append right after a pick %0d",
             append_then_pick, pick_then_append);
    $display("appends to a queue in flight %0d, in the cycle of its head advance %0d",
             appends_inflight, appends_at_advance);
    $display("prefetches raced by a tail write %0d, appends behind a prefetched tail %0d",
             raced_prefetches, tail_prefetch_appends);
    $display("heads hidden with no stalled append %0d, held behind a stalled append %0d",
             hidden_heads, hidden_by_append);
    if (hidden_heads != 0) fail($sformatf("queue heads hidden %0d times", hidden_heads));
    $display("flushes %0d drop-mode appends %0d flush-drop events %0d status checks %0d", flushes,
             drop_appends, flush_drop_events, status_checks);
    $display("appends linked into a queue that stormed while they waited %0d", links_over_storm);
    rp_cover_pkg::report();
    if (same_cycle_pairs == 0 || only_entry_pairs == 0 || append_then_pick == 0
        || pick_then_append == 0)
      fail("append and pick never met");
    if (flushes == 0 || drop_appends == 0) fail("drop mode not exercised");
    if (succ_needed == 0) fail("no head advance was needed");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
