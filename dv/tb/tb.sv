// ============================================================================
// tb.sv : top-level testbench of the traffic manager
// ============================================================================

`timescale 1ns / 1ps

`include "rp_tm_defs.vh"

// Counts and times mix int and longint, and widen exactly as written.
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module tb;

  import rp_tm_model_pkg::*;
  import rp_tb_pkg::*;

  // ==========================================================================
  // Build
  // ==========================================================================
`ifdef RP_TB_BUILD_B
  localparam int NUM_PORTS = 4;
  localparam int QUEUES_PER_PORT = 16;
  localparam int CLASS_GROUPS = 4;
  localparam int BUILD = `RP_BUILD_B;
`else
  localparam int NUM_PORTS = 18;
  localparam int QUEUES_PER_PORT = 8;
  localparam int CLASS_GROUPS = 4;
  localparam int BUILD = `RP_BUILD_A;
`endif
  localparam int NUM_CELLS = 16384;
  localparam int COPY_ENTRIES = 4096;

  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int DEST_W = 1 << PORT_W;
  localparam int QID_W = $clog2(QUEUES_PER_PORT);
  localparam int CELL_W = $clog2(NUM_CELLS);
  localparam int NUM_QUEUES = NUM_PORTS * QUEUES_PER_PORT;
  localparam int NC_QUEUE = QUEUES_PER_PORT - 1;

  localparam real HALF_PERIOD = 1.3;
  localparam real RESET_SKEW = 0.1;

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam bit [15:0] REG_ID = 16'h0000;
  localparam bit [15:0] REG_SIZES = 16'h0004;
  localparam bit [15:0] REG_SHARED_SIZE = 16'h0014;
  localparam bit [15:0] REG_CAL_LEN = 16'h0034;
  localparam bit [15:0] REG_APPLY = 16'h0038;
  localparam bit [15:0] REG_MALFORMED_DROPS = 16'h0040;
  localparam bit [15:0] REG_LOSSLESS_DROPS = 16'h0044;
  localparam bit [15:0] REG_SHARED_USED = 16'h0050;
  localparam bit [15:0] REG_FREE_CELLS = 16'h0054;
  localparam bit [15:0] REG_PROFILE = 16'h0080;
  localparam bit [15:0] REG_CAL_SLOT = 16'h0200;
  localparam bit [15:0] REG_PG_PROFILE = 16'h0400;
  localparam bit [15:0] REG_G_QUANTUM_SHADOW = 16'h0800;
  localparam bit [15:0] REG_Q_QUANTUM_SHADOW = 16'h1000;
  localparam bit [15:0] REG_Q_DROPS = 16'h2000;
  localparam bit [15:0] REG_UNMAPPED = 16'h0008;
  localparam bit [31:0] ID_VALUE = 32'h5250_5400 + BUILD;
  localparam bit [31:0] SIZES_VALUE = {8'd0, 8'(CLASS_GROUPS), 8'(QUEUES_PER_PORT), 8'(NUM_PORTS)};

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic                      clk;
  logic                      rst_n;
  logic                      rst_n_next;

  logic                      s_enq_valid;
  logic                      s_enq_ready;
  logic [     `RP_LEN_W-1:0] s_enq_length;
  logic [        PORT_W-1:0] s_enq_port;
  logic [    `RP_PRIO_W-1:0] s_enq_prio;
  logic [        DEST_W-1:0] s_enq_dest;
  logic [`RP_QUEUE_IN_W-1:0] s_enq_queue;

  logic                      m_grant_valid;
  logic                      m_grant_ready;
  logic [        CELL_W-1:0] m_grant_cell;
  logic                      m_grant_first;
  logic                      m_grant_last;
  logic                      m_grant_drop;

  logic                      m_deq_valid;
  logic                      m_deq_ready;
  logic [        CELL_W-1:0] m_deq_cell;
  logic [        PORT_W-1:0] m_deq_port;
  logic [         QID_W-1:0] m_deq_queue;
  logic                      m_deq_first;
  logic                      m_deq_last;
  logic [   `RP_BYTES_W-1:0] m_deq_bytes;
  logic                      m_deq_mark;

  logic [     NUM_PORTS-1:0] credit_return;
  logic [   NUM_PORTS*8-1:0] pause_rx;
  logic [   NUM_PORTS*8-1:0] xoff_tx;
  logic                      stat_sched_eval;

  logic                      s_apb_psel;
  logic                      s_apb_penable;
  logic                      s_apb_pwrite;
  logic [`RP_APB_ADDR_W-1:0] s_apb_paddr;
  logic [`RP_APB_DATA_W-1:0] s_apb_pwdata;
  logic [               3:0] s_apb_pstrb;
  logic [               2:0] s_apb_pprot;
  logic [`RP_APB_DATA_W-1:0] s_apb_prdata;
  logic                      s_apb_pready;
  logic                      s_apb_pslverr;

  // ==========================================================================
  // Clock and reset
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  initial begin
    rst_n      = 1'b0;
    rst_n_next = 1'b0;
    pause_rx   = '0;
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================
  rp_tm #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES),
      .BUILD          (BUILD)
  ) dut (
      .*
  );

  // ==========================================================================
  // Testbench components
  // ==========================================================================
  rp_tb_ingress #(
      .NUM_PORTS(NUM_PORTS),
      .QPP      (QUEUES_PER_PORT),
      .PORT_W   (PORT_W),
      .DEST_W   (DEST_W)
  ) u_ingress (
      .clk         (clk),
      .rst_n       (rst_n),
      .rst_n_next  (rst_n_next),
      .s_enq_valid (s_enq_valid),
      .s_enq_ready (s_enq_ready),
      .s_enq_length(s_enq_length),
      .s_enq_port  (s_enq_port),
      .s_enq_prio  (s_enq_prio),
      .s_enq_dest  (s_enq_dest),
      .s_enq_queue (s_enq_queue),
      .xoff_tx     (xoff_tx)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_mac
    rp_tb_mac #(
        .PORT  (p),
        .PORT_W(PORT_W)
    ) u_mac (
        .clk          (clk),
        .rst_n        (rst_n),
        .m_deq_valid  (m_deq_valid),
        .m_deq_ready  (m_deq_ready),
        .m_deq_port   (m_deq_port),
        .m_deq_last   (m_deq_last),
        .m_deq_bytes  (m_deq_bytes),
        .credit_return(credit_return[p])
    );
  end

  rp_tb_apb u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (s_apb_psel),
      .penable(s_apb_penable),
      .pwrite (s_apb_pwrite),
      .paddr  (s_apb_paddr),
      .pwdata (s_apb_pwdata),
      .pstrb  (s_apb_pstrb),
      .pprot  (s_apb_pprot),
      .prdata (s_apb_prdata),
      .pready (s_apb_pready),
      .pslverr(s_apb_pslverr)
  );

  // ==========================================================================
  // Ready generators for the ingress writer and the egress reader
  // ==========================================================================
  always @(posedge clk) begin
    m_grant_ready <= (grant_bp == 0) || (($urandom % 100) >= grant_bp);
    m_deq_ready   <= (deq_bp == 0) || (($urandom % 100) >= deq_bp);
  end

  // ==========================================================================
  // Monitors into the model
  // ==========================================================================
  longint first_cycle_enq;
  bit     expect_first_enq;
  bit     first_enq_seen;

  // Drop beats and reuse of released pointers
  longint drop_beats;
  bit     reuse_watch;
  longint reuse_grants;
  longint reuse_next_cycle;
  longint reuse_gap_min = -1;

`ifndef RP_TB_GATES
  // ==========================================================================
  // Appends against the model's copy list
  // ==========================================================================
  class rp_append_group;
    int id;
    int queues[$];
    bit copies[$];
    longint times[$];
  endclass

  int             app_ids   [$];
  int             app_counts[$];
  rp_append_group app_done  [$];
  rp_append_group app_open;
  int             app_left;

  function automatic void clear_appends();
    app_ids.delete();
    app_counts.delete();
    app_done.delete();
    app_open = null;
  endfunction

  // Packets enter the copy unit in order and leave as one append per
  // admitted destination, so each append belongs to the oldest open packet.
  function automatic void observe_appends();
    if (dut.pkt_valid && dut.pkt_ready) begin
      app_ids.push_back(int'(dut.pkt_id));
      app_counts.push_back($countones(dut.pkt_dest));
    end
    if (dut.app_valid && dut.app_ready) begin
      if (app_open == null) begin
        if (app_ids.size() == 0) begin
          tb_error($sformatf("append to queue %0d with no packet at the copy unit", dut.app_queue));
          return;
        end
        app_open    = new();
        app_open.id = app_ids.pop_front();
        app_left    = app_counts.pop_front();
      end
      app_open.queues.push_back(int'(dut.app_queue));
      app_open.copies.push_back(dut.app_qd[$high(dut.app_qd)]);
      app_open.times.push_back(cycle);
      app_left--;
      if (app_left <= 0) begin
        app_done.push_back(app_open);
        app_open = null;
      end
    end
    while (app_done.size() != 0 && model.app_wait.size() != 0) begin
      rp_append_group group = app_done.pop_front();
      model.on_appends(cycle, group.id, group.queues, group.copies, group.times);
    end
  endfunction

  function automatic void check_appends_drained();
    if (app_ids.size() != 0 || app_open != null || app_done.size() != 0)
      tb_error($sformatf(
               "%0d packets at the copy unit and %0d appended groups left unchecked",
               app_ids.size() + (app_open != null),
               app_done.size()
               ));
  endfunction
`endif

  always @(posedge clk) begin
    cycle++;
`ifndef RP_TB_GATES
    if (!rst_n) clear_appends();
`endif
    if (rst_n) begin
      model.sample_pause(cycle, 256'(pause_rx));

      if (m_deq_valid && m_deq_ready) begin
        n_deq_hs++;
        model.on_deq(cycle, int'(m_deq_cell), int'(m_deq_port), int'(m_deq_queue), m_deq_first,
                     m_deq_last, int'(m_deq_bytes), m_deq_mark);
      end

      if (s_enq_valid && s_enq_ready) begin
        n_enq_hs++;
        void'(model.on_enq(
            cycle,
            int'(s_enq_length),
            int'(s_enq_port),
            int'(s_enq_prio),
            32'(s_enq_dest),
            int'(s_enq_queue)
        ));
        if (expect_first_enq) first_enq_seen = 1;
      end
      if (expect_first_enq && !(s_enq_valid && s_enq_ready))
        tb_error("request in the first cycle after reset was not accepted");
      expect_first_enq = 0;

      if (m_grant_valid && m_grant_ready) begin
        n_grant_hs++;
        if (m_grant_drop) drop_beats++;
        if (reuse_watch && !m_grant_drop) begin
          automatic int granted = int'(m_grant_cell);
          automatic longint freed = model.ptr_free_t[granted];
          if (freed >= 0) begin
            reuse_grants++;
            if (cycle - freed == 1) reuse_next_cycle++;
            if (reuse_gap_min < 0 || cycle - freed < reuse_gap_min) reuse_gap_min = cycle - freed;
          end
        end
        model.on_grant(cycle, int'(m_grant_cell), m_grant_first, m_grant_last, m_grant_drop);
      end
`ifndef RP_TB_GATES
      observe_appends();
`endif
    end
  end

  // Departures of one egress port, packet by packet
  int     watch_port = -1;
  int     watch_queue          [              $];
  int     watch_len            [              $];
  longint watch_starts         [QUEUES_PER_PORT];
  int     watch_run_queue = -1;
  longint watch_run_bytes;
  int     watch_pkt_bytes;

  always @(posedge clk) begin
    if (rst_n && watch_port >= 0 && m_deq_valid && m_deq_ready && m_deq_port == watch_port) begin
      if (m_deq_first) begin
        watch_starts[m_deq_queue]++;
        if (m_deq_queue != watch_run_queue) begin
          watch_run_queue = m_deq_queue;
          watch_run_bytes = 0;
        end
      end
      watch_run_bytes += m_deq_bytes;
      watch_pkt_bytes += m_deq_bytes;
      if (m_deq_last) begin
        watch_queue.push_back(m_deq_queue);
        watch_len.push_back(watch_pkt_bytes);
        watch_pkt_bytes = 0;
      end
    end
  end

  // Over every window of departures first to last, the largest distance of
  // queue qa's bytes from half the bytes of qa and qb, and qa's longest run
  function automatic void window_share(int first, int last, int qa, int qb, output longint excess,
                                       output longint run_max);
    longint diff = 0;
    longint diff_min = 0;
    longint diff_max = 0;
    longint run = 0;
    run_max = 0;
    for (int i = first; i <= last && i < watch_queue.size(); i++) begin
      if (watch_queue[i] == qa) begin
        diff += watch_len[i];
        run += watch_len[i];
      end else if (watch_queue[i] == qb) begin
        diff -= watch_len[i];
        run = 0;
      end
      if (run > run_max) run_max = run;
      if (diff > diff_max) diff_max = diff;
      if (diff < diff_min) diff_min = diff;
    end
    excess = (diff_max - diff_min) / 2;
  endfunction

  // ==========================================================================
  // Configuration and setup
  // ==========================================================================
  string  test_name;
  longint watchdog_limit;

  function automatic void set_mac_line_rates(int scale);
    for (int p = 0; p < MAX_PORTS; p++) begin
      mac_unlimited[p] = 0;
      if (BUILD == `RP_BUILD_B) mac_rate[p] = rate_of_gbps(50.0) * scale;
      else if (p >= 16) mac_rate[p] = rate_of_gbps(25.0) * scale;
      else mac_rate[p] = rate_of_gbps(10.0) * scale;
    end
  endfunction

  function automatic longint line_rate(int p);
    if (BUILD == `RP_BUILD_B) return rate_of_gbps(50.0);
    if (p >= 16) return rate_of_gbps(25.0);
    return rate_of_gbps(10.0);
  endfunction

  function automatic int calendar_slots(int p);
    if (BUILD == `RP_BUILD_B) return 1;
    return (p >= 16) ? 5 : 2;
  endfunction

  function automatic void set_mac_unlimited();
    for (int p = 0; p < MAX_PORTS; p++) mac_unlimited[p] = 1;
  endfunction

  task automatic apply_reset(int cycles);
    rst_n_next <= 1'b0;
    rst_n      <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n_next <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  function automatic void reset_models();
    model.reset();
    flush_requests();
    for (int p = 0; p < MAX_PORTS; p++) begin
      gen_count[p]      = 0;
      mac_wire_bytes[p] = 0;
      mac_cells[p]      = 0;
    end
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Wait until every generator has stopped and the model holds nothing
  task automatic wait_drained(longint max_cycles);
    longint start = cycle;
    bit     gen_busy;
    do begin
      @(posedge clk);
      gen_busy = 0;
      for (int p = 0; p < NUM_PORTS; p++)
      if (gen_on[p] && (gen_limit[p] < 0 || gen_count[p] < gen_limit[p])) gen_busy = 1;
    end while ((gen_busy || pending_count() != 0 || s_enq_valid || model.backlog() != 0) &&
               cycle - start < max_cycles);
    if (cycle - start >= max_cycles)
      tb_error(
          $sformatf(
          "traffic did not drain within %0d cycles (%0d packets left)", max_cycles, model.backlog()
          ));
    wait_cycles(64);
  endtask

  function automatic void stop_generators();
    for (int p = 0; p < MAX_PORTS; p++) gen_on[p] = 0;
  endfunction

  function automatic void push_raw(int len, int port, int prio, bit [31:0] dest, int queue);
    rp_req req = new(len, port, prio, dest, queue);
    raw_q.push_back(req);
  endfunction

  // ==========================================================================
  // End of test
  // ==========================================================================
  task automatic finish_test(bit expect_empty = 1);
    model.final_checks(expect_empty);
`ifndef RP_TB_GATES
    if (expect_empty) check_appends_drained();
`endif
    model.print_stats(test_name);
    $display("%s: cycles %0d, s_enq %0d, grant beats %0d, m_deq cells %0d", test_name, cycle,
             n_enq_hs, n_grant_hs, n_deq_hs);
    rp_cover_pkg::report();
    if (model.n_enq == 0 || model.n_grant_beats == 0) tb_error("the test saw no traffic");
    if (model.errors != 0 || tb_errors != 0) begin
      $display("TEST FAILED: %0d model errors, %0d testbench errors", model.errors, tb_errors);
      $error("test %s failed", test_name);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  endtask

  initial begin : watchdog
    wait (watchdog_limit > 0);
    while (cycle < watchdog_limit) @(posedge clk);
    $display("TEST FAILED: watchdog expired after %0d cycles", cycle);
    $error("watchdog");
    $finish;
  end

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Single packets of edge lengths on a few ports
  task automatic test_smoke();
    int lengths[5] = '{1, 64, 256, 257, 9216};
    for (int i = 0; i < 5; i++) begin
      int src = (i * 5) % NUM_PORTS;
      int dst = (i * 3 + 1) % NUM_PORTS;
      push_raw(lengths[i], src, 0, 32'd1 << dst, i % QUEUES_PER_PORT);
    end
    for (int i = 0; i < 5; i++) push_raw(lengths[i], 1, 1, 32'd1 << 2, 1);
    u_apb.expect_read(REG_ID, ID_VALUE);
    u_apb.expect_read(REG_SIZES, SIZES_VALUE);
    u_apb.expect_error(1'b0, REG_UNMAPPED);
    u_apb.expect_error(1'b1, REG_ID);
    wait_drained(50000);
    if (model.n_admitted != 10) tb_error($sformatf("%0d of 10 admitted", model.n_admitted));
    u_apb.expect_read(REG_SHARED_USED, 0);
    u_apb.expect_read(REG_FREE_CELLS, NUM_CELLS);
  endtask

  // Random unicast traffic with backpressure
  task automatic test_random(int packets_per_port);
    grant_bp = 30;
    deq_bp   = 30;
    set_mac_line_rates(4);
    for (int p = 0; p < NUM_PORTS; p++) begin
      gen_on[p]        = 1;
      gen_rate[p]      = line_rate(p) * 4;
      gen_len_mode[p]  = LEN_MIXED;
      gen_dest_mode[p] = DEST_RANDOM;
      gen_random_pq[p] = 1;
      gen_limit[p]     = packets_per_port;
    end
    wait_drained(2000000);
  endtask

  // Malformed requests between well-formed ones
  task automatic test_malformed();
    int expected = 0;
    push_raw(64, 0, 0, 32'd1 << 1, 0);
    push_raw(0, 0, 0, 32'd1 << 1, 0);
    expected++;
    push_raw(9217, 1, 0, 32'd1 << 1, 0);
    expected++;
    push_raw(16383, 1, 2, 32'd1 << 2, 0);
    expected++;
    push_raw(9216, 2, 0, 32'd1 << 3, 1);
    if ((1 << PORT_W) > NUM_PORTS) begin
      push_raw(64, NUM_PORTS, 0, 32'd1 << 1, 0);
      expected++;
      push_raw(64, (1 << PORT_W) - 1, 0, 32'd1 << 1, 0);
      expected++;
    end
    if (QUEUES_PER_PORT < 16) begin
      push_raw(64, 0, 0, 32'd1 << 1, QUEUES_PER_PORT);
      expected++;
      push_raw(64, 0, 0, 32'd1 << 1, 15);
      expected++;
    end
    push_raw(64, 0, 0, 32'd0, 0);
    expected++;
    if (DEST_W > NUM_PORTS) begin
      push_raw(64, 0, 0, 32'd1 << NUM_PORTS, 0);
      expected++;
      push_raw(64, 0, 0, ~((32'd1 << NUM_PORTS) - 1), 0);
      expected++;
      push_raw(100, 3, 0, (32'd1 << NUM_PORTS) | 32'd1, 2);
    end
    push_raw(1, 0, 0, 32'd1 << 1, 0);
    push_raw(64, 0, 0, 32'd0, 15);
    expected++;
    wait_drained(50000);
    if (model.n_malformed != expected)
      tb_error($sformatf(
               "model counted %0d malformed drops, expected %0d", model.n_malformed, expected));
    u_apb.expect_read(REG_MALFORMED_DROPS, expected);
  endtask

  // 64-byte unicast on every port with unlimited MACs
  task automatic test_full_rate();
    longint c0, e0, g0, d0, span;
    real enq_rate, grant_rate, deq_rate;
    int slots_total = 0;
    set_mac_unlimited();

    // Offer each port its calendar share of one packet per cycle, because the
    // calendar divides the decisions in proportion to port speed
    for (int p = 0; p < NUM_PORTS; p++) slots_total += calendar_slots(p);
    for (int p = 0; p < NUM_PORTS; p++) begin
      real share = 0.998 * calendar_slots(p) / slots_total;
      gen_on[p]   = 1;
      gen_rate[p] = longint'(share * (64 + WIRE_OVERHEAD) * RATE_ONE);
      gen_len[p]  = 64;
    end
    wait_cycles(2000);
    c0 = cycle;
    e0 = n_enq_hs;
    g0 = n_grant_hs;
    d0 = n_deq_hs;
    wait_cycles(20000);
    span       = cycle - c0;
    enq_rate   = real'(n_enq_hs - e0) / span;
    grant_rate = real'(n_grant_hs - g0) / span;
    deq_rate   = real'(n_deq_hs - d0) / span;
    $display("full_rate: per cycle s_enq %.4f, grant %.4f, m_deq %.4f over %0d cycles", enq_rate,
             grant_rate, deq_rate, span);
    if (enq_rate < 0.99) tb_error($sformatf("s_enq rate %.4f below one per cycle", enq_rate));
    if (grant_rate < 0.99) tb_error($sformatf("grant rate %.4f below one per cycle", grant_rate));
    if (deq_rate < 0.99) tb_error($sformatf("m_deq rate %.4f below one per cycle", deq_rate));
    stop_generators();
    wait_drained(200000);
  endtask

  // 9,216-byte unicast on every port with unlimited MACs. The window opens
  // once the cells held grow by no more than 1% of the cycles of a step.
  localparam longint SETTLE_STEP = 1000;
  localparam longint SETTLE_GROWTH = 10;
  localparam longint SETTLE_MAX = 60000;

  task automatic test_full_rate_jumbo(longint window);
    longint start, c0, g0, d0, held0, step0, span, growth;
    real grant_rate, deq_rate;
    watchdog_limit = cycle + SETTLE_MAX + window + 400000;
    set_mac_unlimited();
    for (int p = 0; p < NUM_PORTS; p++) begin
      gen_on[p]   = 1;
      gen_rate[p] = -1;
      gen_len[p]  = 9216;
    end
    start = cycle;
    wait_cycles(5000);

    // Steady buffer
    do begin
      step0 = model.in_use;
      wait_cycles(SETTLE_STEP);
      growth = model.in_use - step0;
    end while (growth > SETTLE_GROWTH && cycle - start < SETTLE_MAX);
    $display("full_rate_jumbo: %0d cells held after %0d cycles, %0d more than %0d cycles before",
             model.in_use, cycle - start, growth, SETTLE_STEP);
    if (growth > SETTLE_GROWTH)
      tb_error($sformatf("cells held still grow by %0d per %0d cycles", growth, SETTLE_STEP));

    c0    = cycle;
    g0    = n_grant_hs - drop_beats;
    d0    = n_deq_hs;
    held0 = model.in_use;
    wait_cycles(window);
    span       = cycle - c0;
    grant_rate = real'(n_grant_hs - drop_beats - g0) / span;
    deq_rate   = real'(n_deq_hs - d0) / span;
    $display("full_rate_jumbo: per cycle %.4f cells granted, %.4f dequeued over %0d cycles",
             grant_rate, deq_rate, span);
    $display("full_rate_jumbo: cells held %0d to %0d, %0d drop beats since the start", held0,
             model.in_use, drop_beats);
    if (grant_rate < 0.99) tb_error($sformatf("grant rate %.4f below one per cycle", grant_rate));
    if (deq_rate < 0.99) tb_error($sformatf("m_deq rate %.4f below one per cycle", deq_rate));
    stop_generators();
    wait_drained(400000);
  endtask

  // 64-byte unicast at line rate on every port
  task automatic test_line_rate(longint window);
    longint c0;
    longint b0         [MAX_PORTS];
    int     misses = 0;
    set_mac_line_rates(1);
    for (int p = 0; p < NUM_PORTS; p++) begin
      gen_on[p]        = 1;
      gen_rate[p]      = line_rate(p);
      gen_len[p]       = 64;
      gen_dest_mode[p] = DEST_FIXED;
      gen_dest[p]      = (p % 2 == 0) ? p + 1 : p - 1;
      if (p >= 16) gen_dest[p] = p;
    end
    wait_cycles(5000);
    c0 = cycle;
    for (int p = 0; p < NUM_PORTS; p++) b0[p] = mac_wire_bytes[p];
    wait_cycles(window);
    for (int p = 0; p < NUM_PORTS; p++) begin
      real expected = real'(line_rate(p)) / RATE_ONE * real'(cycle - c0);
      real seen = real'(mac_wire_bytes[p] - b0[p]);
      real ratio = seen / expected;
      $display("line_rate: port %0d at %.4f of line rate (%0d wire bytes)", p, ratio,
               mac_wire_bytes[p] - b0[p]);
      if (ratio < 0.995) misses++;
    end
    if (misses != 0) tb_error($sformatf("%0d ports below 99.5%% of line rate", misses));
    if (model.n_lossless_drops != 0) tb_error("lossless drops while PFC active");
    stop_generators();
    wait_drained(200000);
  endtask

  // One backlogged queue of one port
  task automatic test_single_queue();
    longint c0, d0;
    real interval;
    set_mac_unlimited();
    for (int p = 0; p < 2; p++) begin
      gen_on[p]        = 1;
      gen_rate[p]      = -1;
      gen_len[p]       = 64;
      gen_dest_mode[p] = DEST_FIXED;
      gen_dest[p]      = 0;
      gen_queue[p]     = 1;
    end
    wait_cycles(2000);
    c0 = cycle;
    d0 = model.n_deq_pkts;
    wait_cycles(10000);
    interval = real'(cycle - c0) / real'(model.n_deq_pkts - d0);
    $display("single_queue: one packet every %.3f cycles", interval);
    if (interval > 5.0) tb_error($sformatf("interval %.3f cycles exceeds 5", interval));
    stop_generators();
    wait_drained(200000);
  endtask

  // Multi-cell packets back to back in one queue
  task automatic test_multicell_b2b();
    deq_bp = 20;
    set_mac_unlimited();
    for (int i = 0; i < 200; i++) begin
      int len = (i % 7 == 3) ? rand_range(1, 256) : rand_range(257, 9216);
      push_raw(len, i % NUM_PORTS, 0, 32'd1 << 1, 2);
    end
    wait_drained(500000);
  endtask

  // Single-cell arrivals into one queue at swept gaps
  task automatic test_append_pick_race();
    set_mac_unlimited();
    for (int gap = 0; gap <= 12; gap++) begin
      for (int i = 0; i < 40; i++) begin
        push_raw(rand_range(1, 256), (gap + i) % NUM_PORTS, 0, 32'd1 << 2, 1);
        wait_cycles(gap + 1);
        while (raw_q.size() > 1) @(posedge clk);
      end
      wait_cycles(30);
    end
    wait_drained(100000);
  endtask

  // Eight rotating queues of one port, drain, then resume
  task automatic test_bank_conflict();
    set_mac_unlimited();
    for (int phase = 0; phase < 3; phase++) begin
      deq_bp = (phase == 1) ? 0 : 60;
      for (int p = 0; p < 4; p++) begin
        gen_on[p]         = 1;
        gen_rate[p]       = -1;
        gen_len[p]        = 64;
        gen_dest_mode[p]  = DEST_FIXED;
        gen_dest[p]       = NUM_PORTS - 1;
        gen_queue[p]      = 0;
        gen_queue_span[p] = (QUEUES_PER_PORT < 8) ? QUEUES_PER_PORT : 8;
        gen_queue_step[p] = p;
        gen_limit[p]      = gen_count[p] + 1500;
      end
      wait_drained(200000);
    end
  endtask

  // Packets that cross a group's minimum reservation, then drain
  task automatic test_min_crossing();
    logic [31:0] value;
    set_mac_line_rates(1);
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 60; i++) push_raw(6 * 256 - round, round, 1, 32'd1 << 3, 1);
      for (int i = 0; i < 20; i++) push_raw(5 * 256 + 7, round, 2, 32'd1 << 2, 2);
      wait_cycles(400);
      u_apb.read(REG_SHARED_USED, value);
      $display("min_crossing: round %0d shared pool %0d cells in use under traffic", round, value);
      if (value == 0) tb_error("SHARED_USED read 0 with the minimum exceeded");
      wait_drained(200000);
      u_apb.expect_read(REG_SHARED_USED, 0);
      u_apb.expect_read(REG_FREE_CELLS, NUM_CELLS);
    end
  endtask

  // Reset under traffic, then a request and an APB read in the first cycle
  task automatic test_reset_mid_traffic();
    logic [31:0] value;
    bit err, timeout;
    grant_bp = 20;
    deq_bp   = 20;
    set_mac_line_rates(4);
    for (int p = 0; p < NUM_PORTS; p++) begin
      gen_on[p]        = 1;
      gen_rate[p]      = line_rate(p) * 4;
      gen_len_mode[p]  = LEN_MIXED;
      gen_dest_mode[p] = DEST_RANDOM;
      gen_random_pq[p] = 1;
    end
    wait_cycles(3000 + ($urandom % 2000));
    $display("reset_mid_traffic: reset at cycle %0d with %0d packets in the model", cycle,
             model.backlog());

    stop_generators();
    rst_n_next <= 1'b0;
    rst_n      <= 1'b0;
    wait_cycles(2);
    reset_models();
    wait_cycles(3);
    push_raw(64, 0, 0, 32'd1 << 1, 0);
    rst_n_next <= 1'b1;
    expect_first_enq = 1;
    @(posedge clk);
    rst_n <= 1'b1;
    u_apb.access(1'b0, 16'h0000, 32'h0, value, err, timeout);
    wait_cycles(8);
    if (!first_enq_seen) tb_error("no request accepted in the first cycle after reset");
    if (timeout) tb_error("APB read in the first cycle after reset timed out");
    else if (err || value != ID_VALUE)
      tb_error($sformatf("APB read in the first cycle after reset: %h, error %0b", value, err));

    for (int p = 0; p < NUM_PORTS; p++) begin
      gen_limit[p] = 100;
      gen_count[p] = 0;
      gen_on[p]    = 1;
    end
    wait_drained(2000000);
  endtask

  // Backlogged DRR queues of one port with unequal quanta
  task automatic program_quanta(int port, int queue_quanta[], int group_quanta[]);
    for (int q = 0; q < QUEUES_PER_PORT; q++)
      u_apb.write(REG_Q_QUANTUM_SHADOW + 16'((port * QUEUES_PER_PORT + q) * 4), queue_quanta[q]);
    for (int g = 0; g < CLASS_GROUPS; g++)
      u_apb.write(REG_G_QUANTUM_SHADOW + 16'((port * CLASS_GROUPS + g) * 4), group_quanta[g]);
    u_apb.write(REG_APPLY, 32'd1 << port);
  endtask

  task automatic test_fairness();
    int queue_quanta[] = new[QUEUES_PER_PORT];
    int group_quanta[] = new[CLASS_GROUPS];
    int target = 0;
    int span = QUEUES_PER_PORT - 1;

    foreach (queue_quanta[q]) queue_quanta[q] = 9216 * (1 + q % 3) + 1500 * (q % 2);
    for (int g = 0; g < CLASS_GROUPS; g++) group_quanta[g] = 9216 * (1 + g % 3);
    program_quanta(target, queue_quanta, group_quanta);
    model.set_quanta(target, queue_quanta, group_quanta);

    set_mac_line_rates(4);
    for (int p = 1; p < NUM_PORTS && p < 9; p++) begin
      gen_on[p]         = 1;
      gen_rate[p]       = -1;
      gen_len_mode[p]   = LEN_MIXED;
      gen_dest_mode[p]  = DEST_FIXED;
      gen_dest[p]       = target;
      gen_queue[p]      = 0;
      gen_queue_span[p] = span;
      gen_keep[p]       = 12;
      gen_depth         = 3;
    end
    wait_cycles(20000);
    model.clear_shares();
    model.fair_enable = 1;
    wait_cycles(200000);
    $display("fairness: worst excess over one quantum plus 9216 bytes: %0d bytes",
             model.fair_worst);
    for (int q = 0; q < span; q++)
      $display(
          "fairness: queue %0d quantum %0d served %0d bytes",
          q,
          queue_quanta[q],
          model.drr_bytes_q[target*QUEUES_PER_PORT+q]
      );
    if (model.fair_worst > 0) tb_error($sformatf("share exceeded by %0d bytes", model.fair_worst));
    model.fair_enable = 0;
    stop_generators();
    wait_drained(2000000);
  endtask

  // Pause on a lossless queue in mid-round
  task automatic test_pause_mid_round();
    int lossless_q = 3;
    int pause_bit = 0 * 8 + model.cfg_prio_map[lossless_q];
    set_mac_line_rates(1);
    xoff_delay = 40;
    for (int p = 1; p < 7; p++) begin
      gen_on[p]        = 1;
      gen_rate[p]      = line_rate(p);
      gen_len_mode[p]  = LEN_MIXED;
      gen_dest_mode[p] = DEST_FIXED;
      gen_dest[p]      = 0;
      gen_queue[p]     = p - 1;
      gen_prio[p]      = model.cfg_prio_map[p-1];
      gen_limit[p]     = 200;
    end
    for (int k = 0; k < 6; k++) begin
      wait_cycles(3000 + ($urandom % 500));
      pause_rx[pause_bit] <= 1'b1;
      wait_cycles(800 + ($urandom % 800));
      pause_rx[pause_bit] <= 1'b0;
    end
    wait_drained(3000000);
    if (model.n_lossless_drops != 0)
      tb_error($sformatf("%0d lossless drops", model.n_lossless_drops));
    u_apb.expect_read(REG_LOSSLESS_DROPS, 0);
  endtask

  // ==========================================================================
  // Directed corner cases
  // ==========================================================================
  localparam int SHARE_BOUND = 9216 + 9216;

  task automatic poll_until(input logic [15:0] addr, input int expected, input longint max_cycles,
                            output logic [31:0] value);
    longint start = cycle;
    do begin
      wait_cycles(50);
      u_apb.read(addr, value);
    end while (value != expected && cycle - start < max_cycles);
  endtask

  task automatic set_shared_size(int cells);
    u_apb.write(REG_SHARED_SIZE, cells);
    model.cfg_shared_size = cells;
  endtask

  task automatic set_profile_min(int profile, int cells);
    u_apb.write(REG_PROFILE + 16'(profile * 16), cells);
    model.cfg_prof_min[profile] = cells;
  endtask

  task automatic expect_idle_buffer(string name);
    logic [31:0] shared_used, free_cells;
    u_apb.read(REG_SHARED_USED, shared_used);
    u_apb.read(REG_FREE_CELLS, free_cells);
    $display("%s: after drain SHARED_USED %0d, FREE_CELLS %0d", name, shared_used, free_cells);
    if (shared_used != 0) tb_error($sformatf("SHARED_USED %0d after drain", shared_used));
    if (free_cells != NUM_CELLS) tb_error($sformatf("FREE_CELLS %0d after drain", free_cells));
  endtask

  // Lossless queue paused part way through each of its turns
  task automatic test_short_pauses();
    int     port = 0;
    int     peer_q = 2;
    int     lossless_q = 3;
    int     pause_bit = port * 8 + model.cfg_prio_map[lossless_q];
    int     turns = 0;
    int     first;
    int     runs = 0;
    longint run_bytes = 0;
    bit     paused = 0;
    longint start;
    longint excess;
    longint run_max;

    watchdog_limit = cycle + 600000;

    set_mac_line_rates(4);
    for (int k = 0; k < 2; k++) begin
      gen_on[1+k]        = 1;
      gen_rate[1+k]      = -1;
      gen_len[1+k]       = 1500;
      gen_dest_mode[1+k] = DEST_FIXED;
      gen_dest[1+k]      = port;
      gen_queue[1+k]     = peer_q + k;
      gen_keep[1+k]      = 4;
    end
    watch_port = port;

    start = cycle;
    while (turns < 40 && cycle - start < 1000000) begin
      @(posedge clk);
      if (!paused && watch_run_queue == lossless_q && watch_run_bytes >= 2000) begin
        pause_rx[pause_bit] <= 1'b1;
        paused = 1;
        turns++;
      end else if (paused && watch_run_queue == peer_q) begin
        pause_rx[pause_bit] <= 1'b0;
        paused = 0;
      end
    end
    pause_rx[pause_bit] <= 1'b0;
    first = watch_queue.size();
    for (int i = 0; i < first; i++) begin
      if (watch_queue[i] != lossless_q) continue;
      if (i == 0 || watch_queue[i-1] != lossless_q) runs++;
      run_bytes += watch_len[i];
    end
    $display("short_pauses: %0d turns of queue %0d paused by cycle %0d, %0d bytes per turn", turns,
             lossless_q, cycle, run_bytes / ((runs > 0) ? runs : 1));
    if (turns < 40) tb_error($sformatf("only %0d of 40 turns were paused", turns));

    wait_cycles(60000);
    window_share(first, watch_queue.size() - 1, lossless_q, peer_q, excess, run_max);
    $display("short_pauses: %0d packets after the pauses, worst window %0d bytes off half share",
             watch_queue.size() - first, excess);
    $display("short_pauses: longest run of queue %0d %0d bytes, bound %0d", lossless_q, run_max,
             SHARE_BOUND);
    if (watch_queue.size() - first < 100) tb_error("too few packets after the pauses");
    if (excess > SHARE_BOUND) tb_error($sformatf("queue share off by %0d bytes", excess));
    if (run_max > SHARE_BOUND)
      tb_error($sformatf("queue %0d held the pointer for %0d bytes", lossless_q, run_max));
    stop_generators();
    wait_drained(500000);
  endtask

  // Network control that fits its minimum while the shared pool is full
  task automatic test_nc_full_pool();
    int            egress = 5;
    int            nc_src = 12;
    int            nc_dst = 9;
    int            pool = 1024;
    longint        drops_before;
    longint        start;
    logic   [31:0] value;
    bit            xoff_any;

    watchdog_limit = cycle + 400000;

    set_shared_size(pool);
    set_mac_line_rates(1);
    mac_rate[egress] = 0;
    for (int p = 0; p < 8; p++) begin
      gen_on[p]        = 1;
      gen_rate[p]      = -1;
      gen_len[p]       = 256;
      gen_prio[p]      = 3;
      gen_dest_mode[p] = DEST_FIXED;
      gen_dest[p]      = egress;
      gen_queue[p]     = 3;
    end
    poll_until(REG_SHARED_USED, pool, 200000, value);
    wait_cycles(500);
    u_apb.read(REG_SHARED_USED, value);
    for (int p = 0; p < 8; p++) xoff_any |= xoff_tx[p*8+3];
    $display("nc_full_pool: SHARED_USED %0d of %0d, lossless XOFF %0b", value, pool, xoff_any);
    if (value != pool) tb_error($sformatf("shared pool reached only %0d of %0d", value, pool));

    drops_before = drop_beats;
    watch_port   = nc_dst;
    push_raw(256, nc_src, 7, 32'd1 << nc_dst, NC_QUEUE);
    start = cycle;
    while (watch_queue.size() == 0 && cycle - start < 20000) @(posedge clk);
    $display("nc_full_pool: network control %0s on m_deq after %0d cycles, %0d drop beats",
             (watch_queue.size() != 0) ? "left" : "did not leave", cycle - start,
             drop_beats - drops_before);
    if (drop_beats != drops_before) tb_error("a drop beat while the pool was full");
    if (watch_queue.size() != 1 || watch_queue[0] != NC_QUEUE || watch_len[0] != 256)
      tb_error("the network-control packet did not leave on its queue");
    u_apb.expect_read(REG_SHARED_USED, pool);

    stop_generators();
    mac_rate[egress] = line_rate(egress);
    wait_drained(1000000);
    u_apb.read(REG_LOSSLESS_DROPS, value);
    $display("nc_full_pool: lossless drops %0d", value);
    if (value != 0) tb_error($sformatf("%0d lossless drops with headroom to spare", value));
    expect_idle_buffer("nc_full_pool");
  endtask

  // Minimum of a group's profile rewritten while the group holds cells
  task automatic test_min_change();
    int          src = 4;
    int          prio = 2;
    int          egress = 6;
    int          profile = 2;
    int          mins        [2][2] = '{'{10, 30}, '{30, 10}};
    logic [31:0] held;
    logic [31:0] changed;
    logic [31:0] later;
    logic [31:0] pg_value;
    int          departed;
    int          held_cells;

    watchdog_limit = cycle + 200000;

    u_apb.read(REG_PG_PROFILE + 16'(src * 4), pg_value);
    pg_value[2*prio+:2] = 2'(profile);
    u_apb.write(REG_PG_PROFILE + 16'(src * 4), pg_value);
    model.cfg_pg_prof[src*8+prio] = profile;
    set_mac_line_rates(1);
    watch_port = egress;

    for (int dir = 0; dir < 2; dir++) begin
      int old_min = mins[dir][0];
      int new_min = mins[dir][1];
      set_profile_min(profile, old_min);

      // 16 cells fill the stalled MAC and 30 stay in the buffer
      mac_rate[egress] = 0;
      departed = watch_queue.size();
      for (int i = 0; i < CREDITS + 30; i++) push_raw(200, src, prio, 32'd1 << egress, prio);
      wait_cycles(1500);
      held_cells = CREDITS + 30 - (watch_queue.size() - departed);
      u_apb.read(REG_SHARED_USED, held);

      fork
        for (int i = 0; i < 5; i++) push_raw(200, src, prio, 32'd1 << egress, prio);
        set_profile_min(profile, new_min);
      join
      wait_cycles(300);
      u_apb.read(REG_SHARED_USED, changed);
      for (int i = 0; i < 5; i++) push_raw(200, src, prio, 32'd1 << egress, prio);
      wait_cycles(300);
      u_apb.read(REG_SHARED_USED, later);
      $display("min_change: minimum %0d to %0d, %0d cells held, SHARED_USED %0d, then %0d, %0d",
               old_min, new_min, held_cells, held, changed, later);
      if (held_cells != 30) tb_error($sformatf("%0d cells held instead of 30", held_cells));

      // Expected from the stored counts
      if (old_min < new_min) begin
        if (held != 30 - old_min) tb_error($sformatf("SHARED_USED %0d with 30 cells held", held));
        if (changed < held || changed > held + 5)
          tb_error($sformatf("SHARED_USED %0d after the change", changed));
        if (later != changed)
          tb_error($sformatf("SHARED_USED %0d after arrivals within the minimum", later));
      end else begin
        if (held != 0) tb_error($sformatf("SHARED_USED %0d with 30 cells held", held));
        if (changed != 5) tb_error($sformatf("SHARED_USED %0d after the change", changed));
        if (later != 10) tb_error($sformatf("SHARED_USED %0d after 5 more arrivals", later));
      end

      mac_rate[egress] = line_rate(egress);
      wait_drained(200000);
      expect_idle_buffer("min_change");

      // Wait for the MAC FIFO to empty and return every credit before the next stall
      wait_cycles(3000);
    end
  endtask

  // Intermittent queue against a backlogged peer with 9,000-byte frames
  task automatic test_neg_deficit();
    int     port = 0;
    int     frame = 9000;
    int     feeds = 0;
    int     pushed = 0;
    longint seen = 0;
    int     first = -1;
    int     last = -1;
    longint start;
    longint excess;
    longint run_max;

    watchdog_limit = cycle + 400000;

    set_mac_line_rates(4);
    gen_on[1]        = 1;
    gen_rate[1]      = -1;
    gen_len[1]       = frame;
    gen_dest_mode[1] = DEST_FIXED;
    gen_dest[1]      = port;
    gen_queue[1]     = 1;
    gen_keep[1]      = 3;
    watch_port       = port;
    wait_cycles(3000);

    // Two frames arrive whenever queue 0 starts its last frame
    start = cycle;
    while (feeds < 12 && cycle - start < 2000000) begin
      if (seen == pushed) begin
        push_raw(frame, 2, 0, 32'd1 << port, 0);
        push_raw(frame, 2, 0, 32'd1 << port, 0);
        pushed += 2;
        feeds++;
      end
      @(posedge clk);
      seen = watch_starts[0];
    end
    while (watch_queue.size() == 0 || watch_starts[0] < pushed) begin
      if (cycle - start > 2000000) break;
      @(posedge clk);
    end
    wait_cycles(4000);
    gen_on[1] = 0;

    for (int i = 0; i < watch_queue.size(); i++) begin
      if (watch_queue[i] == 0 && first < 0) first = i;
      if (watch_queue[i] == 0) last = i;
    end
    window_share(first, last, 0, 1, excess, run_max);
    $display("neg_deficit: %0d refills, %0d frames of queue 0, worst window %0d bytes ", feeds,
             pushed, excess);
    $display("neg_deficit: from half share (bound %0d), longest run %0d bytes", SHARE_BOUND,
             run_max);
    if (feeds < 10) tb_error($sformatf("only %0d refills of queue 0", feeds));
    if (excess > SHARE_BOUND) tb_error($sformatf("queue 0 share off by %0d bytes", excess));
    stop_generators();
    wait_drained(500000);
  endtask

  // Free list run dry, then one MAC released while grants wait
  task automatic test_empty_freelist();
    int            pool = 24576;
    longint        start;
    longint        dry_grants;
    logic   [31:0] value;

    watchdog_limit = cycle + 400000;

    set_shared_size(pool);
    set_mac_line_rates(1);
    for (int p = 0; p < 4; p++) mac_rate[p] = 0;
    for (int p = 0; p < 8; p++) begin
      gen_on[p]        = 1;
      gen_rate[p]      = -1;
      gen_len_mode[p]  = LEN_RANDOM;
      gen_len_max[p]   = 1600;
      gen_dest_mode[p] = DEST_FIXED;
      gen_dest[p]      = p % 4;
      gen_queue[p]     = p % 2;
    end
    start = cycle;
    while (model.in_use < NUM_CELLS && cycle - start < 400000) @(posedge clk);
    $display("empty_freelist: %0d cells referenced at cycle %0d", model.in_use, cycle);
    if (model.in_use != NUM_CELLS) tb_error("the buffer did not fill");

    dry_grants = n_grant_hs - drop_beats;
    wait_cycles(300);
    u_apb.read(REG_FREE_CELLS, value);
    dry_grants = n_grant_hs - drop_beats - dry_grants;
    $display("empty_freelist: FREE_CELLS %0d, %0d grants in 300 cycles, %0d requests waiting",
             value, dry_grants, model.pend.size() + (model.granting != null));
    if (value != 0) tb_error($sformatf("FREE_CELLS %0d with the buffer full", value));
    if (dry_grants != 0) tb_error("cells granted from an empty free list");
    if (model.pend.size() == 0 && model.granting == null) tb_error("no request waits for a grant");

    reuse_watch = 1;
    mac_rate[0] = line_rate(0);
    wait_cycles(5000);
    reuse_watch = 0;
    $display("empty_freelist: %0d released pointers granted again, %0d in the next cycle, ",
             reuse_grants, reuse_next_cycle);
    $display("empty_freelist: earliest %0d cycles after the m_deq handshake", reuse_gap_min);
    if (reuse_grants == 0) tb_error("no released pointer was granted");
    if (reuse_gap_min < 1) tb_error("a pointer was granted in the cycle of its release");

    stop_generators();
    set_mac_unlimited();
    wait_drained(200000);
    expect_idle_buffer("empty_freelist");
  endtask

  // Reset at three points of traffic, then a request and a read at once
  task automatic start_random_traffic(int limit);
    set_mac_line_rates(4);
    for (int p = 0; p < NUM_PORTS; p++) begin
      gen_on[p]        = 1;
      gen_rate[p]      = line_rate(p) * 4;
      gen_len_mode[p]  = LEN_MIXED;
      gen_dest_mode[p] = DEST_RANDOM;
      gen_random_pq[p] = 1;
      gen_limit[p]     = limit;
      gen_count[p]     = 0;
    end
  endtask

  task automatic reset_now(string phase);
    logic [31:0] value;
    bit err, timeout;
    $display("reset_each: reset %s at cycle %0d with %0d packets in the model", phase, cycle,
             model.backlog());
    rst_n_next <= 1'b0;
    rst_n      <= 1'b0;
    stop_generators();
    wait_cycles(2);
    u_apb.abandon();
    reset_models();
    wait_cycles(3);
    push_raw(64, 0, 0, 32'd1 << 1, 0);
    first_enq_seen = 0;
    rst_n_next <= 1'b1;
    expect_first_enq = 1;
    @(posedge clk);
    rst_n <= 1'b1;
    u_apb.access(1'b0, REG_ID, 32'h0, value, err, timeout);
    wait_cycles(8);
    if (!first_enq_seen) tb_error($sformatf("no request accepted after the reset %s", phase));
    if (timeout || err || value != ID_VALUE)
      tb_error($sformatf("APB read after the reset %s gave %h, error %0b", phase, value, err));
    u_apb.expect_read(REG_SHARED_SIZE, model.cfg_shared_size);
  endtask

  task automatic test_reset_each();
    longint start;
    int     burst;

    watchdog_limit = cycle + 400000;

    // In a multi-cell grant
    start_random_traffic(-1);
    wait_cycles(2000);
    start = cycle;
    do
      @(posedge clk);
    while (!(m_grant_valid && m_grant_ready && !m_grant_first && !m_grant_last && !m_grant_drop) &&
           cycle - start < 100000);
    if (cycle - start >= 100000) tb_error("no multi-cell grant seen");
    reset_now("in a multi-cell grant");

    // In a dequeue burst
    start_random_traffic(-1);
    wait_cycles(2000);
    start = cycle;
    burst = 0;
    while (burst < 4 && cycle - start < 100000) begin
      @(posedge clk);
      burst = (m_deq_valid && m_deq_ready) ? burst + 1 : 0;
    end
    if (burst < 4) tb_error("no dequeue burst seen");
    reset_now("in a dequeue burst");

    // In the access phase of a register write that must not land
    start_random_traffic(-1);
    wait_cycles(2000);
    u_apb.open_write(REG_SHARED_SIZE, 32'd100);
    reset_now("in an APB write");

    start_random_traffic(60);
    wait_drained(2000000);
    expect_idle_buffer("reset_each");
  endtask

  // Resets of one cycle at random moments under random unicast traffic
  task automatic test_reset_one_cycle();
    watchdog_limit = cycle + 400000;
    start_random_traffic(-1);
    for (int i = 0; i < 8; i++) begin
      wait_cycles(500 + ($urandom % 2000));
      $display("reset_one_cycle: reset at cycle %0d with %0d packets in the model", cycle,
               model.backlog());

      // rst_n changes just after an edge, so that disable iff (!rst_n) in
      // the checkers covers exactly the edge that samples the reset.
      #(RESET_SKEW) rst_n = 1'b0;
      @(posedge clk);
      reset_models();
      start_random_traffic(-1);
      #(RESET_SKEW) rst_n = 1'b1;
    end

    start_random_traffic(60);
    wait_drained(2000000);
    expect_idle_buffer("reset_one_cycle");
  endtask

  `include "tb_reg_tests.svh"
  `include "tb_sched_tests.svh"
  `include "tb_pfc_tests.svh"
  `include "tb_mcast_tests.svh"
  `include "tb_power_tests.svh"
  `include "tb_gap_tests.svh"
  // These tests read nets inside the block, which a netlist does not keep
`ifndef RP_TB_GATES
  `include "tb_plan_tests.svh"
  `include "tb_cov_tests.svh"
  `include "tb_claim_tests.svh"
  `include "tb_claim_static_tests.svh"
`endif

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin : main
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    model = new(NUM_PORTS, QUEUES_PER_PORT, CLASS_GROUPS, NUM_CELLS, BUILD);
`ifndef RP_TB_GATES
    model.app_watch = 1;
`endif
    void'($value$plusargs("TRACE_PORT=%d", model.trace_port));
    clear_traffic();
    set_mac_line_rates(1);
    grant_bp       = 0;
    deq_bp         = 0;
    xoff_delay     = 16;
    watchdog_limit = 4000000;
    $display("%s: build %0d, %0d ports, %0d queues per port", test_name, BUILD, NUM_PORTS,
             QUEUES_PER_PORT);
    apply_reset(10);
    case (test_name)
      "smoke":              test_smoke();
      "random":             test_random(120);
      "malformed":          test_malformed();
      "full_rate":          test_full_rate();
      "line_rate":          test_line_rate(200000);
      "line_rate_backlog":  test_line_rate_backlog(200000);
      "single_queue":       test_single_queue();
      "multicell_b2b":      test_multicell_b2b();
      "append_pick_race":   test_append_pick_race();
      "bank_conflict":      test_bank_conflict();
      "min_crossing":       test_min_crossing();
      "reset_mid_traffic":  test_reset_mid_traffic();
      "fairness":           test_fairness();
      "pause_mid_round":    test_pause_mid_round();
      "short_pauses":       test_short_pauses();
      "nc_full_pool":       test_nc_full_pool();
      "min_change":         test_min_change();
      "neg_deficit":        test_neg_deficit();
      "empty_freelist":     test_empty_freelist();
      "reset_each":         test_reset_each();
      "registers":          test_registers();
      "counter_drops":      test_counter_drops();
      "quantum_rewrite":    test_quantum_rewrite();
      "nc_preempt":         test_nc_preempt();
      "single_queue_group": test_single_queue_group();
      "small_quanta":       test_small_quanta();
      "calendar_adjacent":  test_calendar_adjacent();
      "nc_strict":          test_nc_strict(60000);
      "calendar_adjacent5": test_calendar_adjacent5();
      "full_rate_jumbo":    test_full_rate_jumbo(20000);
      "calendar_slotless":  test_calendar_slotless();
      "small_quanta_wait":  test_small_quanta_wait();
      "reset_one_cycle":    test_reset_one_cycle();
      default: begin
        automatic bit found = 0;
        pfc_tests(test_name, found);
        if (!found) mcast_tests(test_name, found);
        if (!found) power_tests(test_name, found);
        if (!found) gap_tests(test_name, found);
`ifndef RP_TB_GATES
        if (!found) plan_tests(test_name, found);
        if (!found) cov_tests(test_name, found);
        if (!found) claim_tests(test_name, found);
        if (!found) claim_static_tests(test_name, found);
`endif
        if (!found) tb_error($sformatf("unknown test %s", test_name));
      end
    endcase
    finish_test();
  end

endmodule
