// ============================================================================
// tb_bufmgr.sv : rp_bufmgr unit testbench
// ============================================================================
`include "rp_tm_defs.vh"

module tb_bufmgr #(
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
  localparam int LISTS = 4;
  localparam longint WATCHDOG_CYCLES = 600000;
  localparam bit SMALL = (NUM_CELLS <= 256);
  localparam int MAX_PKT_CELLS = SMALL ? 6 : `RP_MAX_CELLS;
  localparam longint SETTLE_CYCLES = 4;
  localparam int MAX_ERRORS = 20;

  localparam logic [1:0] CELL_FREE = 2'd0;
  localparam logic [1:0] CELL_ALLOC = 2'd1;
  localparam logic [1:0] CELL_DETACHED = 2'd2;

  localparam int REF_LIMIT = (1 << REFCNT_W) - 1;
  localparam int MAX_REFS = (NUM_PORTS + 1 < REF_LIMIT) ? NUM_PORTS + 1 : REF_LIMIT;
  localparam int BURST_REFS = (MAX_REFS < 17) ? MAX_REFS : 17;
  localparam int DESC_FOCUS = 6;

  localparam logic [1:0] COPY_IDLE = 2'd0;
  localparam logic [1:0] COPY_LISTED = 2'd1;
  localparam logic [1:0] COPY_DETACHED = 2'd2;
  localparam logic [1:0] COPY_READ = 2'd3;

  // ==========================================================================
  // Clock, reset and DUT signals
  // ==========================================================================
  logic                   clk;
  logic                   rst_n;

  logic                   s_dec_valid;
  logic                   s_dec_ready;
  logic                   s_dec_drop;
  logic [`RP_NCELL_W-1:0] s_dec_ncells;
  logic [  `RP_LEN_W-1:0] s_dec_len;
  logic [     PORT_W-1:0] s_dec_port;
  logic [   `RP_PG_W-1:0] s_dec_pg;
  logic [  NUM_PORTS-1:0] s_dec_dest;
  logic [  NUM_PORTS-1:0] s_dec_mark;
  logic [      QID_W-1:0] s_dec_queue;

  logic                   m_grant_valid;
  logic                   m_grant_ready;
  logic [     CELL_W-1:0] m_grant_cell;
  logic                   m_grant_first;
  logic                   m_grant_last;
  logic                   m_grant_drop;

  logic                   m_pkt_valid;
  logic                   m_pkt_ready;
  logic [     CELL_W-1:0] m_pkt_id;
  logic [     CELL_W-1:0] m_pkt_last;
  logic [  `RP_LEN_W-1:0] m_pkt_len;
  logic [     PORT_W-1:0] m_pkt_port;
  logic [   `RP_PG_W-1:0] m_pkt_pg;
  logic [  NUM_PORTS-1:0] m_pkt_dest;
  logic [  NUM_PORTS-1:0] m_pkt_mark;
  logic [      QID_W-1:0] m_pkt_queue;

  logic                   s_dsc_valid;
  logic                   s_dsc_ready;
  logic [     CELL_W-1:0] s_dsc_id;
  logic [   REFCNT_W-1:0] s_dsc_count;
  logic [  `RP_LEN_W-1:0] s_dsc_len;
  logic [     PORT_W-1:0] s_dsc_port;
  logic [   `RP_PG_W-1:0] s_dsc_pg;

  logic                   s_ltw_valid;
  logic                   s_ltw_ready;
  logic [     CELL_W-1:0] s_ltw_cell;
  logic [       QD_W-1:0] s_ltw_qd;

  logic                   s_lpf_valid;
  logic                   s_lpf_ready;
  logic [     CELL_W-1:0] s_lpf_cell;
  logic                   s_lpf_rsp_valid;
  logic [     LINK_W-1:0] s_lpf_rsp_data;

  logic                   s_lrd_valid;
  logic                   s_lrd_ready;
  logic [     CELL_W-1:0] s_lrd_cell;
  logic                   s_lrd_rsp_valid;
  logic [     LINK_W-1:0] s_lrd_rsp_data;

  logic                   cfree_valid;
  logic [     CELL_W-1:0] cfree_cell;

  logic                   s_rdec_valid;
  logic                   s_rdec_ready;
  logic [     CELL_W-1:0] s_rdec_id;

  logic                   s_det_valid;
  logic                   s_det_ready;
  logic [       QD_W-1:0] s_det_qd;
  logic [      CNT_W-1:0] s_det_count;

  logic                   m_wcr_valid;
  logic                   m_wcr_ready;
  logic [     COPY_W-1:0] m_wcr_copy;
  logic                   m_wcr_rsp_valid;
  logic [     CELL_W-1:0] m_wcr_rsp_id;
  logic [       QD_W-1:0] m_wcr_rsp_qd;
  logic                   wcfree_valid;
  logic [     COPY_W-1:0] wcfree_copy;

  logic                   irw_valid;
  logic [     PORT_W-1:0] irw_port;
  logic [   `RP_PG_W-1:0] irw_pg;
  logic [`RP_NCELL_W-1:0] irw_cells;

  logic [      CNT_W-1:0] stat_free_cells;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  rp_bufmgr #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_dut (
      .*
  );

  // ==========================================================================
  // Transactions
  // ==========================================================================
  typedef struct packed {
    logic                   drop;
    logic [`RP_NCELL_W-1:0] ncells;
    logic [`RP_LEN_W-1:0]   len;
    logic [PORT_W-1:0]      port;
    logic [`RP_PG_W-1:0]    pg;
    logic [NUM_PORTS-1:0]   dest;
    logic [NUM_PORTS-1:0]   mark;
    logic [QID_W-1:0]       queue;
  } decision_t;

  typedef struct packed {
    logic [CELL_W-1:0] addr;
    logic [QD_W-1:0]   qd;
  } link_write_t;

  typedef struct packed {
    logic [PORT_W-1:0]      port;
    logic [`RP_PG_W-1:0]    pg;
    logic [`RP_NCELL_W-1:0] cells;
  } release_t;

  typedef struct packed {
    longint            due;
    logic [LINK_W-1:0] expect_data;
    logic [LINK_W-1:0] expect_mask;
    logic              alt_valid;
    logic [LINK_W-1:0] alt_data;
    logic [CELL_W-1:0] addr;
  } read_t;

  typedef struct packed {
    longint            due;
    logic [COPY_W-1:0] copy;
    logic [CELL_W-1:0] id;
    logic [QD_W-1:0]   qd;
  } copy_read_t;

  class packet;
    decision_t              dec;
    logic      [CELL_W-1:0] cells          [$];
    logic      [  QD_W-1:0] qd;
    longint                 settle_cycle;
    int                     pending_writes;
    int                     refs;
    bit                     is_copy;
    int                     copy_index;
    packet                  parent;
  endclass

  // ==========================================================================
  // Testbench state
  // ==========================================================================
  longint                   cycle = 0;
  int                       errors = 0;
  int                       seed;

  logic        [       1:0] cell_state         [   NUM_CELLS];
  logic        [LINK_W-1:0] link_data          [   NUM_CELLS];
  logic        [LINK_W-1:0] link_mask          [   NUM_CELLS];
  int                       state_count        [           3];
  int                       next_fresh;

  decision_t                dec_todo           [           $];
  decision_t                dec_sent           [           $];
  packet                    building;
  int                       beat_index;
  packet                    pkt_expect         [           $];
  packet                    done_pkts          [           $];
  packet                    lists              [       LISTS] [$];
  bit                       list_frozen        [       LISTS];
  packet                    parked             [           $];
  link_write_t              ltw_queue          [           $];
  packet                    ltw_owner          [           $];
  read_t                    lpf_reads          [           $];
  read_t                    lrd_reads          [           $];
  release_t                 irw_expect         [           $];
  logic        [CELL_W-1:0] free_queue         [           $];
  longint                   free_due           [           $];

  packet                    walk_pkt;
  int                       walk_list;
  int                       walk_index;
  bit                       lrd_from_walk;
  int                       det_list;

  // multicast references
  bit                       desc_mode;
  packet                    mc_live            [           $];
  packet                    dsc_todo           [           $];
  packet                    rdec_pkts          [           $];
  longint                   rdec_due           [           $];
  packet                    rdec_current;
  copy_read_t               copy_reads         [           $];
  packet                    copy_read_owner    [           $];
  int                       copy_pool          [           $];
  logic        [       1:0] copy_state         [COPY_ENTRIES];
  packet                    copy_parent        [COPY_ENTRIES];
  logic        [  QD_W-1:0] copy_succ          [COPY_ENTRIES];
  int                       open_copies;
  bit                       wcr_stalled;
  logic        [COPY_W-1:0] wcr_stalled_copy;

  // knobs, written by the sequence on the falling edge
  bit                       gen_enable;
  int                       gen_drop_pct;
  int                       gen_gap_pct;
  int                       gen_max_cells;
  int                       gen_single_pct;
  int                       grant_ready_pct;
  int                       pkt_ready_pct;
  bit                       consume_enable;
  int                       walk_pct;
  bit                       park_mode;
  int                       det_pct;
  int                       lpf_pct;
  int                       stress_bank;
  bit                       trickle_mode;
  int                       mc_pct;
  int                       mc_refs;
  int                       copy_pct;
  int                       dsc_gap_pct;
  int                       rdec_gap_pct;
  bit                       rdec_burst_mode;
  int                       dec_bank;
  packet                    dec_recent         [           $];
  int                       wcr_ready_pct;
  int                       det_zero_pct;

  // measurements
  int                       grants_total;
  int                       drops_total;
  int                       pkts_total;
  int                       lrd_checked;
  int                       lpf_checked;
  int                       same_cycle_new;
  int                       det_total;
  int                       irw_total;
  int                       read_stalls;
  int                       bank_stalls;
  int                       dry_releases;
  int                       dry_latency_max;
  int                       quiet_checks;
  longint                   first_burst_grant;
  longint                   last_burst_grant;
  int                       burst_grants;
  int                       mc_total;
  int                       mc_released;
  int                       mc_discarded;
  int                       rdec_total;
  int                       rdec_switches;
  int                       rdec_run;
  int                       max_rdec_run;
  longint                   last_rdec_cycle;
  logic        [CELL_W-1:0] last_rdec_id;
  packet                    last_rdec_pkt;
  int                       copies_made;
  int                       copies_consumed;
  int                       copies_detached;
  int                       copies_lost;
  int                       copies_lost_unread;
  int                       wcr_total;
  int                       wcfree_total;
  int                       zero_dets;
  int                       walker_releases;

  // free-while-dry tracking
  bit                       dry_pending;
  logic        [CELL_W-1:0] dry_cell;
  longint                   dry_cycle;

  // previous-cycle handshake stability
  bit                       grant_stalled;
  logic        [CELL_W+2:0] grant_stalled_word;
  bit                       pkt_stalled;
  logic        [CELL_W-1:0] pkt_stalled_id;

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

  function automatic logic [QD_W-1:0] make_qd(decision_t dec, logic [CELL_W-1:0] id);
    logic [QD_W-1:0] qd;
    qd                        = '0;
    qd[QD_MARK_BIT]           = dec.mark != 0;
    qd[QD_PG_LSB+:`RP_PG_W]   = dec.pg;
    qd[QD_PORT_LSB+:PORT_W]   = dec.port;
    qd[QD_LEN_LSB+:`RP_LEN_W] = dec.len;
    qd[QD_ID_LSB+:ID_W]       = ID_W'(id);
    qd[QD_COPY_BIT]           = 1'b0;
    return qd;
  endfunction

  function automatic decision_t random_decision(bit single);
    decision_t dec;
    int        cells;
    dec        = '0;
    dec.drop   = chance(gen_drop_pct);
    cells      = single ? 1 : 1 + rnd(gen_max_cells);
    dec.ncells = `RP_NCELL_W'(cells);
    dec.len    = `RP_LEN_W'((cells - 1) * `RP_CELL_BYTES + 1 + rnd(`RP_CELL_BYTES));
    dec.port   = PORT_W'(rnd(NUM_PORTS));
    dec.pg     = `RP_PG_W'(rnd(8));
    dec.dest   = NUM_PORTS'($urandom) | (NUM_PORTS'(1) << rnd(NUM_PORTS));
    dec.mark   = NUM_PORTS'($urandom) & dec.dest;
    dec.queue  = QID_W'(rnd(QUEUES_PER_PORT));
    return dec;
  endfunction

  function automatic int count_state(logic [1:0] state);
    return state_count[state];
  endfunction

  function automatic void set_state(logic [CELL_W-1:0] addr, logic [1:0] state);
    state_count[cell_state[addr]]--;
    state_count[state]++;
    cell_state[addr] = state;
  endfunction

  function automatic read_t snapshot(logic [CELL_W-1:0] addr);
    read_t rd;
    rd             = '0;
    rd.due         = cycle + `RP_LINK_RD_LAT;
    rd.addr        = addr;
    rd.expect_data = link_data[addr];
    rd.expect_mask = link_mask[addr];
    // A write in the same cycle is not ordered by the rules, so both are taken.
    if (s_ltw_valid && s_ltw_ready && s_ltw_cell == addr) begin
      rd.alt_valid = 1'b1;
      rd.alt_data  = s_ltw_qd;
    end
    return rd;
  endfunction

  function automatic void check_read(read_t rd, logic [LINK_W-1:0] data, string name);
    bit ok;
    ok = ((data ^ rd.expect_data) & rd.expect_mask) == 0;
    if (!ok && rd.alt_valid && data == rd.alt_data) begin
      ok = 1'b1;
      same_cycle_new++;
    end
    if (!ok)
      fail($sformatf(
           "%s of cell %0d returned %h, expected %h under mask %h",
           name,
           rd.addr,
           data,
           rd.expect_data,
           rd.expect_mask
           ));
  endfunction

  function automatic bit list_has_pending(int list);
    for (int i = 0; i < lists[list].size(); i++)
    if (lists[list][i].pending_writes != 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int lists_total();
    int total = 0;
    for (int l = 0; l < LISTS; l++) total += lists[l].size();
    return total;
  endfunction

  function automatic bit busy();
    return dec_todo.size() != 0 || dec_sent.size() != 0 || s_dec_valid || pkt_expect.size() != 0
        || done_pkts.size() != 0 || ltw_queue.size() != 0 || s_ltw_valid || s_det_valid
        || s_lpf_valid || s_lrd_valid || lpf_reads.size() != 0 || lrd_reads.size() != 0
        || free_queue.size() != 0 || irw_expect.size() != 0 || walk_pkt != null
        || dsc_todo.size() != 0 || s_dsc_valid || rdec_pkts.size() != 0 || s_rdec_valid
        || copy_reads.size() != 0 || open_copies != 0;
  endfunction

  // ==========================================================================
  // Multicast references
  // ==========================================================================
  function automatic packet make_copy(packet parent);
    packet entry;
    int    index;
    index                     = copy_pool.pop_front();
    entry                     = new();
    entry.dec                 = parent.dec;
    entry.is_copy             = 1'b1;
    entry.copy_index          = index;
    entry.parent              = parent;
    entry.settle_cycle        = cycle;
    entry.qd                  = make_qd(parent.dec, '0);
    entry.qd[QD_MARK_BIT]     = chance(50);
    entry.qd[QD_ID_LSB+:ID_W] = ID_W'(index);
    entry.qd[QD_COPY_BIT]     = 1'b1;
    copy_state[index]         = COPY_LISTED;
    copy_parent[index]        = parent;
    // The successor stays junk until an entry is appended behind the copy.
    copy_succ[index]          = QD_W'({$urandom, $urandom});
    copies_made++;
    return entry;
  endfunction

  function automatic void release_packet(packet pkt);
    release_t rel;
    rel.port  = pkt.dec.port;
    rel.pg    = pkt.dec.pg;
    rel.cells = pkt.dec.ncells;
    irw_expect.push_back(rel);
    foreach (pkt.cells[c]) begin
      if (cell_state[pkt.cells[c]] != CELL_ALLOC)
        fail($sformatf("multicast cell %0d not allocated at its release", pkt.cells[c]));
      set_state(pkt.cells[c], CELL_DETACHED);
      link_mask[pkt.cells[c]] = '0;
    end
    foreach (mc_live[i])
    if (mc_live[i] == pkt) begin
      mc_live.delete(i);
      break;
    end
    mc_released++;
  endfunction

  // The stimulus never takes a count below zero, so this only catches testbench faults.
  function automatic void drop_reference(packet pkt);
    if (pkt.refs <= 0) begin
      fail($sformatf("testbench dropped a reference of released packet %0d", pkt.cells[0]));
      return;
    end
    pkt.refs--;
    if (pkt.refs == 0) release_packet(pkt);
  endfunction

  function automatic void add_decrement(packet pkt, longint due);
    rdec_pkts.push_back(pkt);
    rdec_due.push_back(due);
  endfunction

  // With a bank in focus only decrements of packets in that descriptor bank
  // go, each to a packet other than the last few, so the write-backs pile up
  // behind reads of their own bank.
  function automatic int pick_focus();
    int    ready   [$];
    packet distinct[$];
    foreach (rdec_pkts[i]) begin
      if (rdec_due[i] > cycle || int'(rdec_pkts[i].cells[0] % 8) != dec_bank) continue;
      if (rdec_pkts[i] inside {distinct}) continue;
      distinct.push_back(rdec_pkts[i]);
      if (!(rdec_pkts[i] inside {dec_recent})) ready.push_back(i);
    end
    if (distinct.size() < DESC_FOCUS || ready.size() == 0) return -1;
    dec_recent.push_back(rdec_pkts[ready[0]]);
    if (dec_recent.size() >= DESC_FOCUS) void'(dec_recent.pop_front());
    return ready[0];
  endfunction

  function automatic int pick_decrement();
    int ready[$];
    if (dec_bank >= 0) return pick_focus();
    foreach (rdec_pkts[i]) if (rdec_due[i] <= cycle) ready.push_back(i);
    if (ready.size() == 0) return -1;
    if (rdec_burst_mode) begin
      foreach (ready[i]) if (rdec_pkts[ready[i]] == rdec_current) return ready[i];
      return ready[0];
    end
    if (chance(rdec_gap_pct)) return -1;
    return ready[rnd(ready.size())];
  endfunction

  // ==========================================================================
  // Model reset
  // ==========================================================================
  function automatic void clear_model();
    for (int i = 0; i < NUM_CELLS; i++) begin
      cell_state[i] = CELL_FREE;
      link_mask[i]  = '0;
    end
    state_count[CELL_FREE]     = NUM_CELLS;
    state_count[CELL_ALLOC]    = 0;
    state_count[CELL_DETACHED] = 0;
    next_fresh                 = 0;
    dec_todo.delete();
    dec_sent.delete();
    building   = null;
    beat_index = 0;
    pkt_expect.delete();
    done_pkts.delete();
    for (int l = 0; l < LISTS; l++) begin
      lists[l].delete();
      list_frozen[l] = 1'b0;
    end
    parked.delete();
    ltw_queue.delete();
    ltw_owner.delete();
    lpf_reads.delete();
    lrd_reads.delete();
    irw_expect.delete();
    free_queue.delete();
    free_due.delete();
    walk_pkt      = null;
    dry_pending   = 1'b0;
    grant_stalled = 1'b0;
    pkt_stalled   = 1'b0;

    mc_discarded += mc_live.size();
    mc_live.delete();
    dsc_todo.delete();
    rdec_pkts.delete();
    rdec_due.delete();
    copy_reads.delete();
    copy_read_owner.delete();
    copy_pool.delete();
    for (int i = 0; i < COPY_ENTRIES; i++) begin
      if (copy_state[i] == COPY_DETACHED || copy_state[i] == COPY_READ) copies_lost++;
      if (copy_state[i] == COPY_DETACHED) copies_lost_unread++;
      copy_pool.push_back(i);
      copy_state[i]  = COPY_IDLE;
      copy_parent[i] = null;
    end
    if (desc_mode) copy_pool.shuffle();
    rdec_current = null;
    open_copies = 0;
    wcr_stalled = 1'b0;
    last_rdec_cycle = -2;
    last_rdec_pkt = null;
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
      s_dec_valid     <= 1'b0;
      m_grant_ready   <= 1'b0;
      m_pkt_ready     <= 1'b0;
      s_ltw_valid     <= 1'b0;
      s_lpf_valid     <= 1'b0;
      s_lrd_valid     <= 1'b0;
      cfree_valid     <= 1'b0;
      s_det_valid     <= 1'b0;
      s_dsc_valid     <= 1'b0;
      s_rdec_valid    <= 1'b0;
      m_wcr_ready     <= 1'b0;
      m_wcr_rsp_valid <= 1'b0;
      clear_model();
    end else begin
      step();
    end
  end

  // Outputs must be idle from the second reset cycle on.
  logic rst_n_q;
  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if (!rst_n && !rst_n_q && (m_grant_valid || m_pkt_valid || irw_valid || s_lpf_rsp_valid
                               || s_lrd_rsp_valid || m_wcr_valid || wcfree_valid))
      fail("output valid while in reset");
    if (rst_n && !desc_mode && (m_wcr_valid || wcfree_valid))
      fail("walker copy access without multicast");
  end

  task automatic step();
    bit          hs_dec;
    bit          hs_grant;
    bit          hs_pkt;
    bit          hs_ltw;
    bit          hs_lpf;
    bit          hs_lrd;
    bit          hs_det;
    bit          hs_dsc;
    bit          hs_rdec;
    bit          hs_wcr;
    int          index;
    copy_read_t  crd;
    read_t       rd;
    release_t    rel;
    link_write_t wr;
    packet       pkt;
    decision_t   dec;
    int          list;

    hs_dec   = s_dec_valid && s_dec_ready;
    hs_grant = m_grant_valid && m_grant_ready;
    hs_pkt   = m_pkt_valid && m_pkt_ready;
    hs_ltw   = s_ltw_valid && s_ltw_ready;
    hs_lpf   = s_lpf_valid && s_lpf_ready;
    hs_lrd   = s_lrd_valid && s_lrd_ready;
    hs_det   = s_det_valid && s_det_ready;
    hs_dsc   = s_dsc_valid && s_dsc_ready;
    hs_rdec  = s_rdec_valid && s_rdec_ready;
    hs_wcr   = m_wcr_valid && m_wcr_ready;

    // ------------------------------------------------------------------------
    // Read responses
    // ------------------------------------------------------------------------
    if (lpf_reads.size() != 0 && lpf_reads[0].due == cycle) begin
      rd = lpf_reads.pop_front();
      if (!s_lpf_rsp_valid) fail($sformatf("prefetch of cell %0d got no response", rd.addr));
      else begin
        check_read(rd, s_lpf_rsp_data, "prefetch");
        lpf_checked++;
      end
    end else if (s_lpf_rsp_valid) fail("prefetch response without a request");
    if (lrd_reads.size() != 0 && lrd_reads[0].due == cycle) begin
      rd = lrd_reads.pop_front();
      if (!s_lrd_rsp_valid) fail($sformatf("link read of cell %0d got no response", rd.addr));
      else begin
        check_read(rd, s_lrd_rsp_data, "link read");
        lrd_checked++;
      end
    end else if (s_lrd_rsp_valid) fail("link read response without a request");
    if (hs_lpf) lpf_reads.push_back(snapshot(s_lpf_cell));
    if (hs_lrd) lrd_reads.push_back(snapshot(s_lrd_cell));
    if (s_lpf_valid && !s_lpf_ready) read_stalls++;
    if (s_lrd_valid && !s_lrd_ready) read_stalls++;
    if (park_mode && (s_lpf_valid && !s_lpf_ready || s_lrd_valid && !s_lrd_ready)) bank_stalls++;

    // ------------------------------------------------------------------------
    // Decisions and grants
    // ------------------------------------------------------------------------
    if (hs_dec) dec_sent.push_back(dec_todo.pop_front());

    if (grant_stalled && (!m_grant_valid
        || {m_grant_cell, m_grant_first, m_grant_last, m_grant_drop} != grant_stalled_word))
      fail("grant beat changed before it was taken");
    grant_stalled      = m_grant_valid && !m_grant_ready;
    grant_stalled_word = {m_grant_cell, m_grant_first, m_grant_last, m_grant_drop};

    if (hs_grant) begin
      grants_total++;
      if (dec_sent.size() == 0) fail("grant beat without a decision");
      else begin
        dec = dec_sent[0];
        if (dec.drop) begin
          drops_total++;
          if (!(m_grant_first && m_grant_last && m_grant_drop))
            fail($sformatf(
                 "drop decision gave beat first=%0b last=%0b drop=%0b",
                 m_grant_first,
                 m_grant_last,
                 m_grant_drop
                 ));
          void'(dec_sent.pop_front());
        end else begin
          if (beat_index == 0) begin
            building     = new();
            building.dec = dec;
          end
          if (m_grant_drop) fail("admitted packet got a drop beat");
          if (m_grant_first != (beat_index == 0))
            fail($sformatf("first flag %0b on beat %0d", m_grant_first, beat_index));
          if (m_grant_last != (beat_index == int'(dec.ncells) - 1))
            fail($sformatf("last flag %0b on beat %0d of %0d", m_grant_last, beat_index, dec.ncells
                 ));
          if (cell_state[m_grant_cell] == CELL_ALLOC)
            fail($sformatf("cell %0d granted while allocated", m_grant_cell));
          if (int'(m_grant_cell) >= next_fresh) begin
            if (int'(m_grant_cell) != next_fresh)
              fail($sformatf("never-used cell %0d granted before %0d", m_grant_cell, next_fresh));
            next_fresh = int'(m_grant_cell) + 1;
          end
          if (dry_pending) begin
            if (m_grant_cell != dry_cell)
              fail($sformatf(
                   "cell %0d granted while released cell %0d waited", m_grant_cell, dry_cell));
            else if (cycle - dry_cycle > 2)
              fail($sformatf(
                   "released cell %0d granted %0d cycles after its release",
                   dry_cell,
                   cycle - dry_cycle
                   ));
            dry_releases++;
            if (int'(cycle - dry_cycle) > dry_latency_max)
              dry_latency_max = int'(cycle - dry_cycle);
            dry_pending = 1'b0;
          end
          set_state(m_grant_cell, CELL_ALLOC);
          link_mask[m_grant_cell] = '0;
          building.cells.push_back(m_grant_cell);
          beat_index++;
          if (beat_index == int'(dec.ncells)) begin
            building.qd = make_qd(dec, building.cells[0]);
            pkt_expect.push_back(building);
            building   = null;
            beat_index = 0;
            void'(dec_sent.pop_front());
          end
        end
        if (burst_grants >= 0 && gen_gap_pct == 0) begin
          if (first_burst_grant < 0) first_burst_grant = cycle;
          last_burst_grant = cycle;
          burst_grants++;
        end
      end
    end

    // ------------------------------------------------------------------------
    // Completed packets
    // ------------------------------------------------------------------------
    if (pkt_stalled && (!m_pkt_valid || m_pkt_id != pkt_stalled_id))
      fail("completed packet changed before it was taken");
    pkt_stalled    = m_pkt_valid && !m_pkt_ready;
    pkt_stalled_id = m_pkt_id;

    if (m_pkt_valid && pkt_expect.size() == 0) fail("completed packet before its last grant");
    if (hs_pkt && pkt_expect.size() != 0) begin
      pkt = pkt_expect.pop_front();
      pkts_total++;
      if (m_pkt_id != pkt.cells[0] || m_pkt_last != pkt.cells[$])
        fail($sformatf(
             "completed packet id %0d last %0d, expected %0d and %0d",
             m_pkt_id,
             m_pkt_last,
             pkt.cells[0],
             pkt.cells[$]
             ));
      if (m_pkt_len != pkt.dec.len || m_pkt_port != pkt.dec.port || m_pkt_pg != pkt.dec.pg
          || m_pkt_dest != pkt.dec.dest || m_pkt_mark != pkt.dec.mark
          || m_pkt_queue != pkt.dec.queue)
        fail($sformatf("completed packet %0d fields differ from its decision", m_pkt_id));
      for (int i = 0; i + 1 < pkt.cells.size(); i++) begin
        link_data[pkt.cells[i]] = LINK_W'(pkt.cells[i+1]);
        link_mask[pkt.cells[i]] = LINK_W'({CELL_W{1'b1}});
      end
      pkt.settle_cycle = cycle + SETTLE_CYCLES;
      if (park_mode && pkt.cells.size() == 1) parked.push_back(pkt);
      else if (desc_mode && chance(mc_pct)) begin
        pkt.refs = (mc_refs != 0) ? mc_refs : 2 + rnd(MAX_REFS - 1);
        mc_live.push_back(pkt);
        dsc_todo.push_back(pkt);
        mc_total++;
      end else done_pkts.push_back(pkt);
    end

    // ------------------------------------------------------------------------
    // Descriptor writes and count decrements
    // ------------------------------------------------------------------------
    if (hs_dsc) begin
      pkt = dsc_todo.pop_front();
      if (s_dsc_id != pkt.cells[0]) fail("descriptor write changed under backpressure");
      for (int r = 0; r < pkt.refs; r++) begin
        if (copy_pool.size() != 0 && chance(copy_pct)) done_pkts.push_back(make_copy(pkt));
        else add_decrement(pkt, rdec_burst_mode ? cycle : cycle + longint'(rnd(40)));
      end
    end

    if (hs_rdec) begin
      rdec_total++;
      if (last_rdec_cycle == cycle - 1 && last_rdec_id == s_rdec_id) rdec_run++;
      else rdec_run = 1;
      if (rdec_run > max_rdec_run) max_rdec_run = rdec_run;
      if (last_rdec_pkt != null && last_rdec_pkt != rdec_current && last_rdec_pkt.refs > 0)
        rdec_switches++;
      last_rdec_cycle = cycle;
      last_rdec_id    = s_rdec_id;
      last_rdec_pkt   = rdec_current;
      drop_reference(rdec_current);
    end

    // ------------------------------------------------------------------------
    // Walker copy reads and copy frees
    // ------------------------------------------------------------------------
    if (copy_reads.size() != 0 && copy_reads[0].due == cycle) begin
      void'(copy_reads.pop_front());
      pkt = copy_read_owner.pop_front();
      if (pkt.refs == 1) walker_releases++;
      drop_reference(pkt);
    end

    if (wcr_stalled && (!m_wcr_valid || m_wcr_copy != wcr_stalled_copy))
      fail("walker copy read changed before it was taken");
    wcr_stalled      = m_wcr_valid && !m_wcr_ready;
    wcr_stalled_copy = m_wcr_copy;

    if (hs_wcr) begin
      wcr_total++;
      if (copy_state[m_wcr_copy] != COPY_DETACHED)
        fail($sformatf("walker read copy %0d in state %0d", m_wcr_copy, copy_state[m_wcr_copy]));
      else begin
        copy_state[m_wcr_copy] = COPY_READ;
        crd.due                = cycle + `RP_COPY_RD_LAT;
        crd.copy               = m_wcr_copy;
        crd.id                 = copy_parent[m_wcr_copy].cells[0];
        crd.qd                 = copy_succ[m_wcr_copy];
        copy_reads.push_back(crd);
        copy_read_owner.push_back(copy_parent[m_wcr_copy]);
      end
    end

    if (wcfree_valid) begin
      wcfree_total++;
      if (copy_state[wcfree_copy] != COPY_READ)
        fail($sformatf(
             "copy %0d freed by the walker in state %0d", wcfree_copy, copy_state[wcfree_copy]));
      else begin
        copy_state[wcfree_copy] = COPY_IDLE;
        copy_pool.push_back(int'(wcfree_copy));
        open_copies--;
      end
    end

    // ------------------------------------------------------------------------
    // Ingress releases from the walker
    // ------------------------------------------------------------------------
    if (irw_valid) begin
      irw_total++;
      if (irw_expect.size() == 0) fail("walker release with no detached packet");
      else if (desc_mode) begin
        // Multicast releases and list walks may finish in any order.
        index = -1;
        foreach (irw_expect[i])
        if (index < 0 && irw_expect[i] == {irw_port, irw_pg, irw_cells}) index = i;
        if (index < 0)
          fail($sformatf(
               "walker release port %0d pg %0d cells %0d matches no expected release",
               irw_port,
               irw_pg,
               irw_cells
               ));
        else irw_expect.delete(index);
      end else begin
        rel = irw_expect.pop_front();
        if (irw_port != rel.port || irw_pg != rel.pg || irw_cells != rel.cells)
          fail($sformatf(
               "walker release port %0d pg %0d cells %0d, expected %0d %0d %0d",
               irw_port,
               irw_pg,
               irw_cells,
               rel.port,
               rel.pg,
               rel.cells
               ));
      end
    end

    // ------------------------------------------------------------------------
    // Link writes, frees and detaches take effect
    // ------------------------------------------------------------------------
    if (hs_ltw) begin
      link_data[s_ltw_cell] = s_ltw_qd;
      link_mask[s_ltw_cell] = '1;
      pkt = ltw_owner.pop_front();
      if (pkt != null) pkt.pending_writes--;
    end

    if (cfree_valid) begin
      if (cell_state[cfree_cell] != CELL_ALLOC) fail("testbench freed a cell it does not own");
      set_state(cfree_cell, CELL_FREE);
      link_mask[cfree_cell] = '0;
      if (trickle_mode && dec_sent.size() != 0 && count_state(
              CELL_FREE
          ) == 1 && count_state(
              CELL_DETACHED
          ) == 0) begin
        dry_pending = 1'b1;
        dry_cell    = cfree_cell;
        dry_cycle   = cycle;
      end
    end

    if (hs_det && det_list < 0) begin
      det_total++;
      zero_dets++;
    end else if (hs_det) begin
      det_total++;
      list = det_list;
      for (int i = 0; i < lists[list].size(); i++) begin
        pkt = lists[list][i];
        if (pkt.is_copy) begin
          copy_state[pkt.copy_index] = COPY_DETACHED;
          open_copies++;
          copies_detached++;
          continue;
        end
        rel.port  = pkt.dec.port;
        rel.pg    = pkt.dec.pg;
        rel.cells = pkt.dec.ncells;
        irw_expect.push_back(rel);
        for (int c = 0; c < pkt.cells.size(); c++) begin
          set_state(pkt.cells[c], CELL_DETACHED);
          link_mask[pkt.cells[c]] = '0;
        end
      end
      lists[list].delete();
      list_frozen[list] = 1'b0;
    end

    // ------------------------------------------------------------------------
    // Drive decisions and readies
    // ------------------------------------------------------------------------
    if (gen_enable && dec_todo.size() < 2)
      dec_todo.push_back(random_decision(chance(gen_single_pct)));
    if (!s_dec_valid || hs_dec) begin
      if (dec_todo.size() != 0 && !chance(gen_gap_pct)) begin
        dec = dec_todo[0];
        s_dec_valid  <= 1'b1;
        s_dec_drop   <= dec.drop;
        s_dec_ncells <= dec.ncells;
        s_dec_len    <= dec.len;
        s_dec_port   <= dec.port;
        s_dec_pg     <= dec.pg;
        s_dec_dest   <= dec.dest;
        s_dec_mark   <= dec.mark;
        s_dec_queue  <= dec.queue;
      end else begin
        s_dec_valid <= 1'b0;
      end
    end
    m_grant_ready <= chance(grant_ready_pct);
    m_pkt_ready   <= chance(pkt_ready_pct);

    // ------------------------------------------------------------------------
    // Drive descriptors, decrements and copy read responses
    // ------------------------------------------------------------------------
    if (desc_mode) begin
      if (!s_dsc_valid || hs_dsc) begin
        if (dsc_todo.size() != 0 && !chance(dsc_gap_pct)) begin
          pkt = dsc_todo[0];
          s_dsc_valid <= 1'b1;
          s_dsc_id    <= pkt.cells[0];
          s_dsc_count <= REFCNT_W'(pkt.refs);
          s_dsc_len   <= pkt.dec.len;
          s_dsc_port  <= pkt.dec.port;
          s_dsc_pg    <= pkt.dec.pg;
        end else s_dsc_valid <= 1'b0;
      end

      if (!s_rdec_valid || hs_rdec) begin
        index = pick_decrement();
        if (index >= 0) begin
          rdec_current = rdec_pkts[index];
          rdec_pkts.delete(index);
          rdec_due.delete(index);
          s_rdec_valid <= 1'b1;
          s_rdec_id    <= rdec_current.cells[0];
        end else begin
          s_rdec_valid <= 1'b0;
          s_rdec_id    <= CELL_W'($urandom);
        end
      end

      m_wcr_ready <= chance(wcr_ready_pct);
      index = (copy_reads.size() != 0 && copy_reads[0].due == cycle + 1) ? 0 : -1;
      m_wcr_rsp_valid <= index == 0;
      m_wcr_rsp_id    <= (index == 0) ? copy_reads[0].id : CELL_W'($urandom);
      m_wcr_rsp_qd    <= (index == 0) ? copy_reads[0].qd : QD_W'({$urandom, $urandom});
    end else begin
      s_dsc_valid     <= 1'b0;
      s_rdec_valid    <= 1'b0;
      m_wcr_ready     <= 1'b1;
      m_wcr_rsp_valid <= 1'b0;
    end

    // ------------------------------------------------------------------------
    // Append completed packets to the lists
    // ------------------------------------------------------------------------
    if (done_pkts.size() != 0 && done_pkts[0].settle_cycle <= cycle) begin
      list = rnd(LISTS);
      if (!list_frozen[list] && !(walk_pkt != null && walk_list == list
                                  && lists[list].size() == 1)) begin
        pkt = done_pkts.pop_front();
        if (lists[list].size() != 0 && lists[list][$].is_copy)
          copy_succ[lists[list][$].copy_index] = pkt.qd;
        else if (lists[list].size() != 0) begin
          wr.addr = lists[list][$].cells[$];
          wr.qd   = pkt.qd;
          ltw_queue.push_back(wr);
          ltw_owner.push_back(lists[list][$]);
          lists[list][$].pending_writes++;
        end
        lists[list].push_back(pkt);
      end
    end

    // ------------------------------------------------------------------------
    // Tail link writes
    // ------------------------------------------------------------------------
    if (!s_ltw_valid || hs_ltw) begin
      if (ltw_queue.size() != 0) begin
        wr = ltw_queue.pop_front();
        s_ltw_valid <= 1'b1;
        s_ltw_cell  <= wr.addr;
        s_ltw_qd    <= wr.qd;
      end else if (park_mode && parked.size() != 0 && chance(80)) begin
        pkt = pick_parked();
        if (pkt != null) begin
          s_ltw_valid <= 1'b1;
          s_ltw_cell  <= pkt.cells[0];
          s_ltw_qd    <= QD_W'({$urandom, $urandom});
          ltw_owner.push_back(null);
        end else s_ltw_valid <= 1'b0;
      end else begin
        s_ltw_valid <= 1'b0;
      end
    end

    // ------------------------------------------------------------------------
    // Cell walk and frees
    // ------------------------------------------------------------------------
    if (hs_lrd && lrd_from_walk) begin
      free_queue.push_back(walk_pkt.cells[walk_index]);
      free_due.push_back(cycle + rnd(3));
      walk_index++;
      if (walk_index == walk_pkt.cells.size()) begin
        void'(lists[walk_list].pop_front());
        walk_pkt = null;
      end
    end
    if (walk_pkt == null && consume_enable && !trickle_mode && chance(walk_pct)) start_walk();
    if (park_mode && parked.size() > (SMALL ? 12 : 64)) begin
      pkt = parked.pop_front();
      free_queue.push_back(pkt.cells[0]);
      free_due.push_back(cycle);
    end
    if (walk_pkt == null && trickle_mode && !dry_pending && free_queue.size() == 0
        && dec_sent.size() != 0 && count_state(
            CELL_FREE
        ) == 0 && chance(
            20
        ))
      start_walk();
    if (walk_pkt != null && (!s_lrd_valid || hs_lrd)) begin
      if (walk_index == walk_pkt.cells.size() - 1 && walk_pkt.pending_writes != 0)
        s_lrd_valid <= 1'b0;
      else if (trickle_mode && walk_index != 0 && (free_queue.size() != 0 || dry_pending))
        s_lrd_valid <= 1'b0;
      else begin
        s_lrd_valid   <= 1'b1;
        s_lrd_cell    <= walk_pkt.cells[walk_index];
        lrd_from_walk <= 1'b1;
      end
    end else if (park_mode && parked.size() != 0 && (!s_lrd_valid || hs_lrd)) begin
      pkt = pick_parked();
      s_lrd_valid   <= pkt != null;
      lrd_from_walk <= 1'b0;
      if (pkt != null) s_lrd_cell <= pkt.cells[0];
    end else if (hs_lrd) s_lrd_valid <= 1'b0;

    if (free_queue.size() != 0 && free_due[0] <= cycle) begin
      cfree_valid <= 1'b1;
      cfree_cell  <= free_queue.pop_front();
      void'(free_due.pop_front());
    end else cfree_valid <= 1'b0;

    // ------------------------------------------------------------------------
    // Prefetch reads
    // ------------------------------------------------------------------------
    if (!s_lpf_valid || hs_lpf) begin
      pkt = null;
      if (park_mode) pkt = pick_parked();
      else if (chance(lpf_pct)) begin
        list = rnd(LISTS);
        if (lists[list].size() != 0) pkt = lists[list][rnd(lists[list].size())];
      end
      if (pkt != null && !pkt.is_copy && (park_mode || walk_pkt != pkt)) begin
        s_lpf_valid <= 1'b1;
        s_lpf_cell  <= chance(70) ? pkt.cells[$] : pkt.cells[rnd(pkt.cells.size())];
      end else s_lpf_valid <= 1'b0;
    end

    // ------------------------------------------------------------------------
    // Detach a list
    // ------------------------------------------------------------------------
    if (!s_det_valid || hs_det) begin
      s_det_valid <= 1'b0;
      if (desc_mode && chance(det_zero_pct)) begin
        det_list = -1;
        s_det_valid <= 1'b1;
        s_det_qd    <= QD_W'({$urandom, $urandom});
        s_det_count <= '0;
      end else if (chance(det_pct) && !trickle_mode) begin
        list = rnd(LISTS);
        if (lists[list].size() != 0 && !(walk_pkt != null && walk_list == list)
            && !list_has_pending(
                list
            )) begin
          list_frozen[list] = 1'b1;
          det_list          = list;
          s_det_valid <= 1'b1;
          s_det_qd    <= lists[list][0].qd;
          s_det_count <= CNT_W'(lists[list].size());
        end
      end
    end
  endtask

  function automatic packet pick_parked();
    packet candidates[$];
    foreach (parked[i])
    if (int'(parked[i].cells[0]) % 8 == stress_bank && parked[i].settle_cycle <= cycle)
      candidates.push_back(parked[i]);
    if (candidates.size() == 0) return null;
    return candidates[rnd(candidates.size())];
  endfunction

  // A copy that leaves its queue decrements the count on s_rdec and returns to the pool.
  function automatic void consume_copy(int list);
    packet entry;
    entry = lists[list].pop_front();
    copy_state[entry.copy_index] = COPY_IDLE;
    copy_pool.push_back(entry.copy_index);
    add_decrement(entry.parent, cycle);
    copies_consumed++;
  endfunction

  function automatic void start_walk();
    int start = rnd(LISTS);
    for (int k = 0; k < LISTS; k++) begin
      int l = (start + k) % LISTS;
      if (lists[l].size() != 0 && !list_frozen[l] && lists[l][0].settle_cycle <= cycle
          && lists[l][0].is_copy) begin
        consume_copy(l);
        return;
      end
      if (lists[l].size() != 0 && !list_frozen[l] && lists[l][0].settle_cycle <= cycle) begin
        walk_pkt   = lists[l][0];
        walk_list  = l;
        walk_index = 0;
        return;
      end
    end
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================
  task automatic idle_knobs();
    gen_enable      = 1'b0;
    gen_drop_pct    = 0;
    gen_gap_pct     = 0;
    gen_max_cells   = MAX_PKT_CELLS;
    gen_single_pct  = 0;
    grant_ready_pct = 100;
    pkt_ready_pct   = 100;
    consume_enable  = 1'b1;
    walk_pct        = 100;
    park_mode       = 1'b0;
    det_pct         = 0;
    lpf_pct         = 0;
    stress_bank     = 0;
    trickle_mode    = 1'b0;
    mc_pct          = 0;
    mc_refs         = 0;
    copy_pct        = 0;
    dsc_gap_pct     = 0;
    rdec_gap_pct    = 0;
    rdec_burst_mode = 1'b0;
    dec_bank        = -1;
    wcr_ready_pct   = 100;
    det_zero_pct    = 0;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Drain everything in flight, free the parked cells, then compare counts.
  task automatic quiet_check(string label, bit drain = 1'b0);
    int guard;
    gen_enable   = 1'b0;
    det_pct      = 0;
    det_zero_pct = 0;
    lpf_pct      = 0;
    walk_pct     = 100;
    guard        = 0;
    while ((dec_todo.size() != 0 || dec_sent.size() != 0 || pkt_expect.size() != 0
            || done_pkts.size() != 0 || s_dec_valid) && guard < 200000) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 200000) fail($sformatf("%s: decisions did not drain", label));
    guard = 0;
    // Descriptor writes still queued add copies to the lists, so they drain first.
    while (drain && (lists_total() != 0 || dsc_todo.size() != 0 || s_dsc_valid
                     || done_pkts.size() != 0) && guard < 200000) begin
      @(negedge clk);
      guard++;
    end
    park_mode      = 1'b0;
    consume_enable = 1'b0;
    foreach (parked[i]) begin
      free_queue.push_back(parked[i].cells[0]);
      free_due.push_back(cycle);
    end
    parked.delete();
    guard = 0;
    while (busy() && guard < 200000) begin
      @(negedge clk);
      guard++;
    end
    wait_cycles(24);
    if (busy())
      fail($sformatf(
           {
             "%s: traffic did not drain (decisions %0d/%0d, packets %0d, link writes %0d, ",
             "reads %0d/%0d, frees %0d, releases %0d, walk %0b, detach %0b)"
           },
           label,
           dec_todo.size(),
           dec_sent.size(),
           pkt_expect.size(),
           ltw_queue.size(),
           lpf_reads.size(),
           lrd_reads.size(),
           free_queue.size(),
           irw_expect.size(),
           walk_pkt != null,
           s_det_valid
           ));
    if (int'(stat_free_cells) != count_state(CELL_FREE) + count_state(CELL_DETACHED))
      fail($sformatf(
           "%s: %0d free cells reported, %0d expected (%0d allocated)",
           label,
           stat_free_cells,
           count_state(
               CELL_FREE
           ) + count_state(
               CELL_DETACHED
           ),
           count_state(
               CELL_ALLOC
           )
           ));
    for (int i = 0; i < NUM_CELLS; i++)
      if (cell_state[i] == CELL_DETACHED) set_state(CELL_W'(i), CELL_FREE);
    if (drain && mc_live.size() != 0)
      fail($sformatf("%s: %0d multicast packets still referenced", label, mc_live.size()));
    quiet_checks++;
    consume_enable = 1'b1;
    $display("quiet point %0d (%s) at cycle %0d: %0d cells allocated", quiet_checks, label, cycle,
             count_state(CELL_ALLOC));
  endtask

  task automatic apply_reset(int length);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(length);
    rst_n = 1'b1;
  endtask

  task automatic random_traffic(int length, int ready_pct);
    gen_enable      = 1'b1;
    gen_drop_pct    = 10;
    gen_gap_pct     = 20;
    gen_single_pct  = 40;
    grant_ready_pct = ready_pct;
    pkt_ready_pct   = ready_pct;
    det_pct         = desc_mode ? 5 : 2;
    lpf_pct         = 50;
    walk_pct        = 12 + rnd(30);
    wait_cycles(length);
  endtask

  task automatic burst(int count);
    burst_grants      = 0;
    first_burst_grant = -1;
    gen_gap_pct       = 0;
    gen_drop_pct      = 0;
    for (int i = 0; i < count; i++) dec_todo.push_back(random_decision(1'b1));
    dec_todo[count/2].drop = 1'b1;
    while (dec_todo.size() != 0 || dec_sent.size() != 0) @(negedge clk);
    if (burst_grants != count || last_burst_grant - first_burst_grant + 1 != count)
      fail($sformatf(
           "%0d back-to-back single-cell packets took %0d cycles",
           burst_grants,
           last_burst_grant - first_burst_grant + 1
           ));
    $display("burst: %0d grants in %0d cycles", burst_grants,
             last_burst_grant - first_burst_grant + 1);
    burst_grants = -1;
  endtask

  task automatic unicast_sequence();
    // back-to-back single cells from reset
    burst(SMALL ? 16 : 64);
    quiet_check("after first burst", 1'b1);

    // random traffic with backpressure
    random_traffic(SMALL ? 6000 : 8000, 100);
    quiet_check("full readiness");
    for (int round = 0; round < 4; round++) begin
      random_traffic(SMALL ? 4000 : 6000, 55 + 10 * round);
      quiet_check($sformatf("backpressure round %0d", round));
    end
    quiet_check("drained", 1'b1);
    idle_knobs();
    burst(SMALL ? 16 : 64);
    quiet_check("after second burst", 1'b1);

    // one link bank under pressure
    for (int bank = 0; bank < 8; bank += 3) begin
      idle_knobs();
      park_mode      = 1'b1;
      stress_bank    = bank;
      gen_enable     = 1'b1;
      gen_single_pct = 100;
      gen_max_cells  = 1;
      wait_cycles(SMALL ? 400 : 1500);
      quiet_check($sformatf("bank %0d pressure", bank));
    end

    // empty free list meeting a decision and a release
    idle_knobs();
    consume_enable = 1'b0;
    gen_enable     = 1'b1;
    gen_max_cells  = SMALL ? 5 : `RP_MAX_CELLS;
    while (!(dec_sent.size() != 0 && count_state(
        CELL_FREE
    ) == 0 && count_state(
        CELL_DETACHED
    ) == 0))
      @(negedge clk);
    gen_enable = 1'b0;
    wait_cycles(20);
    if (stat_free_cells != 0)
      fail($sformatf("free list dry but %0d cells reported", stat_free_cells));
    trickle_mode = 1'b1;
    while (dec_sent.size() != 0 || dec_todo.size() != 0) @(negedge clk);
    trickle_mode = 1'b0;
    quiet_check("after running dry");

    // reset in mid-traffic
    random_traffic(SMALL ? 1500 : 3000, 70);
    apply_reset(5);
    random_traffic(SMALL ? 2000 : 3000, 80);
    quiet_check("after reset in traffic");
  endtask

  task automatic multicast_knobs(int round);
    mc_pct        = 30 + 10 * round;
    copy_pct      = 20 + 15 * round;
    dsc_gap_pct   = 20;
    rdec_gap_pct  = 10 + 15 * round;
    wcr_ready_pct = 40 + 20 * round;
    det_zero_pct  = 1;
  endtask

  // Multicast packets, one burst of back-to-back decrements, then random references.
  task automatic multicast_sequence();
    idle_knobs();
    mc_pct          = 100;
    mc_refs         = BURST_REFS;
    rdec_burst_mode = 1'b1;
    for (int i = 0; i < (SMALL ? 4 : 8); i++) dec_todo.push_back(random_decision(1'b1));
    quiet_check("back-to-back decrements", 1'b1);
    if (max_rdec_run < BURST_REFS)
      fail($sformatf(
           "longest run of decrements on consecutive cycles %0d, expected %0d",
           max_rdec_run,
           BURST_REFS
           ));

    for (int round = 0; round < 4; round++) begin
      idle_knobs();
      multicast_knobs(round);
      random_traffic(SMALL ? 4000 : 6000, 60 + 10 * round);
      quiet_check($sformatf("multicast round %0d", round));
    end
    quiet_check("multicast drained", 1'b1);

    // Decrements of one descriptor bank, several packets in turn, against
    // new descriptor writes. At 32 cells a bank has too few packets for it.
    for (int bank = 0; bank < 8 && !SMALL; bank += 5) begin
      idle_knobs();
      mc_pct   = 100;
      mc_refs  = (MAX_REFS < 6) ? MAX_REFS : 6;
      dec_bank = bank;
      random_traffic(SMALL ? 3000 : 5000, 100);
      dec_bank = -1;
      quiet_check($sformatf("decrements of bank %0d", bank));
    end
    quiet_check("bank decrements drained", 1'b1);

    // reset with references outstanding
    idle_knobs();
    multicast_knobs(2);
    random_traffic(SMALL ? 1500 : 3000, 70);
    apply_reset(5);
    random_traffic(SMALL ? 2000 : 3000, 80);
    quiet_check("multicast after reset", 1'b1);
  endtask

  initial begin
    burst_grants    = -1;
    dry_latency_max = 0;
    desc_mode       = $test$plusargs("desc");
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    idle_knobs();
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;

    if (desc_mode) multicast_sequence();
    else unicast_sequence();

    // coverage and verdict
    $display("grants %0d drops %0d packets %0d detaches %0d walker releases %0d", grants_total,
             drops_total, pkts_total, det_total, irw_total);
    $display("link reads %0d prefetches %0d read stalls %0d (%0d under bank pressure)",
             lrd_checked, lpf_checked, read_stalls, bank_stalls);
    $display("reads that saw a write of the same cycle %0d", same_cycle_new);
    $display("dry releases %0d worst grant latency %0d, quiet checks %0d", dry_releases,
             dry_latency_max, quiet_checks);
    if (det_total == 0 || irw_total == 0) fail("no detached list was walked");
    if (lrd_checked == 0 || lpf_checked == 0) fail("no link read was checked");
    if (drops_total == 0) fail("no drop decision was seen");
    if (desc_mode) begin
      $display("multicast packets %0d released %0d decrements %0d (%0d interleaved)", mc_total,
               mc_released, rdec_total, rdec_switches);
      $display("longest back-to-back decrement run %0d, last references in detached copies %0d",
               max_rdec_run, walker_releases);
      $display("copies made %0d consumed %0d detached %0d read %0d freed %0d, empty detaches %0d",
               copies_made, copies_consumed, copies_detached, wcr_total, wcfree_total, zero_dets);
      if (mc_total == 0 || mc_released + mc_discarded != mc_total)
        fail($sformatf(
             "%0d of %0d multicast packets released, %0d discarded by reset",
             mc_released,
             mc_total,
             mc_discarded
             ));
      if (rdec_switches == 0) fail("no decrements of two packets were interleaved");
      if (copies_detached == 0 || wcr_total + copies_lost_unread != copies_detached
          || wcfree_total + copies_lost != copies_detached)
        fail($sformatf(
             "walker read %0d and freed %0d of %0d detached copies, %0d and %0d lost in reset",
             wcr_total,
             wcfree_total,
             copies_detached,
             copies_lost_unread,
             copies_lost
             ));
      if (copies_consumed == 0) fail("no copy left its queue through a decrement");
      if (walker_releases == 0) fail("no detached copy held the last reference of its packet");
      if (zero_dets == 0) fail("no empty detached list was sent");
      if (!SMALL && !rp_cover_pkg::hits.exists("cp_descriptor_buffer_full"))
        fail("no descriptor write met a buffer held by decrements");
    end else begin
      if (dry_releases == 0) fail("no release met an empty free list");
      if (bank_stalls == 0) fail("no read was held off by a full write buffer");
    end
    rp_cover_pkg::report();
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
