// ============================================================================
// tb_csr.sv : unit testbench of the register block counters
// ============================================================================

`timescale 1ns / 1ps

`include "rp_tm_defs.vh"

// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module tb_csr #(
    parameter int NUM_PORTS       = 18,
    parameter int QUEUES_PER_PORT = 8,
    parameter int CLASS_GROUPS    = 4,
    parameter int NUM_CELLS       = 16384,
    parameter int COPY_ENTRIES    = 4096,
    parameter int BUILD           = `RP_BUILD_A
);

  // ==========================================================================
  // Sizes and register map
  // ==========================================================================
  localparam int NUM_QUEUES = NUM_PORTS * QUEUES_PER_PORT;
  localparam int NUM_GROUPS = NUM_PORTS * CLASS_GROUPS;
  localparam int NUM_PG = NUM_PORTS * `RP_NUM_PRIO;
  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int CNT_W = $clog2(NUM_CELLS) + 1;
  localparam int COPY_CNT_W = $clog2(COPY_ENTRIES) + 1;
  localparam int TIMEOUT = 16;
  localparam realtime DRIVE_DELAY = 200ps;

  localparam bit [15:0] REG_MALFORMED_DROPS = 16'h0040;
  localparam bit [15:0] REG_LOSSLESS_DROPS = 16'h0044;
  localparam bit [15:0] REG_COPY_DROPS = 16'h0048;
  localparam bit [15:0] REG_CREDIT_OVERFLOW = 16'h004C;
  localparam bit [15:0] REG_Q_DROPS = 16'h2000;

  // Counter index: four per-queue arrays, then the three block counters
  localparam int KIND_DROPS = 0;
  localparam int KIND_MARKS = 1;
  localparam int KIND_STORMS = 2;
  localparam int KIND_RESTORES = 3;
  localparam int COUNTER_MALFORMED = 4 * NUM_QUEUES;
  localparam int COUNTER_LOSSLESS = COUNTER_MALFORMED + 1;
  localparam int COUNTER_COPY = COUNTER_MALFORMED + 2;
  localparam int NUM_COUNTERS = COUNTER_MALFORMED + 3;
  localparam longint COUNT_MAX = 64'hFFFF_FFFF;

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic                                  clk;
  logic                                  rst_n;

  logic                                  psel;
  logic                                  penable;
  logic                                  pwrite;
  logic [            `RP_APB_ADDR_W-1:0] paddr;
  logic [            `RP_APB_DATA_W-1:0] pwdata;
  logic [                           3:0] pstrb;
  logic [                           2:0] pprot;
  logic [            `RP_APB_DATA_W-1:0] prdata;
  logic                                  pready;
  logic                                  pslverr;

  logic [              `RP_NUM_PRIO-1:0] cfg_lossless_mask;
  logic [QUEUES_PER_PORT*`RP_PRIO_W-1:0] cfg_prio_map;
  logic [                     CNT_W-1:0] cfg_shared_size;
  logic [    `RP_NUM_PROFILES*CNT_W-1:0] cfg_prof_min;
  logic [    `RP_NUM_PROFILES*CNT_W-1:0] cfg_prof_hdrm;
  logic [    `RP_NUM_PROFILES*CNT_W-1:0] cfg_prof_xoff;
  logic [    `RP_NUM_PROFILES*CNT_W-1:0] cfg_prof_xon;
  logic [         NUM_PG*`RP_PROF_W-1:0] cfg_pg_prof;
  logic [    NUM_QUEUES*`RP_ALPHA_W-1:0] cfg_q_alpha;
  logic [          NUM_QUEUES*CNT_W-1:0] cfg_q_mark;
  logic [                COPY_CNT_W-1:0] cfg_copy_reserve;
  logic [                COPY_CNT_W-1:0] cfg_copy_xoff;
  logic [                COPY_CNT_W-1:0] cfg_copy_xon;
  logic [      `RP_CAL_SLOTS*PORT_W-1:0] cfg_cal_port;
  logic [                   `RP_CAL_W:0] cfg_cal_len;
  logic                                  cfg_cal_load;
  logic [  NUM_QUEUES*`RP_QUANTUM_W-1:0] cfg_q_quantum;
  logic [  NUM_GROUPS*`RP_QUANTUM_W-1:0] cfg_g_quantum;
  logic [                 NUM_PORTS-1:0] cfg_apply;
  logic                                  cfg_wd_enable;
  logic [             `RP_WD_TIME_W-1:0] cfg_wd_detect;
  logic [             `RP_WD_TIME_W-1:0] cfg_wd_restore;
  logic [             `RP_WD_BASE_W-1:0] cfg_wd_timebase;

  logic [                NUM_QUEUES-1:0] evt_q_drop;
  logic [                NUM_QUEUES-1:0] evt_q_flush_drop;
  logic [                NUM_QUEUES-1:0] evt_q_mark;
  logic                                  evt_malformed;
  logic                                  evt_lossless_drop;
  logic                                  evt_copy_drop;
  logic [                NUM_QUEUES-1:0] evt_q_storm;
  logic [                NUM_QUEUES-1:0] evt_q_restore;
  logic [                 NUM_PORTS-1:0] evt_credit_overflow;
  logic [                     CNT_W-1:0] stat_shared_used;
  logic [                     CNT_W-1:0] stat_free_cells;

  // ==========================================================================
  // Clock
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #1.3 clk = ~clk;
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================
  rp_csr #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES),
      .BUILD          (BUILD)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_apb_psel         (psel),
      .s_apb_penable      (penable),
      .s_apb_pwrite       (pwrite),
      .s_apb_paddr        (paddr),
      .s_apb_pwdata       (pwdata),
      .s_apb_pstrb        (pstrb),
      .s_apb_pprot        (pprot),
      .s_apb_prdata       (prdata),
      .s_apb_pready       (pready),
      .s_apb_pslverr      (pslverr),
      .cfg_lossless_mask  (cfg_lossless_mask),
      .cfg_prio_map       (cfg_prio_map),
      .cfg_shared_size    (cfg_shared_size),
      .cfg_prof_min       (cfg_prof_min),
      .cfg_prof_hdrm      (cfg_prof_hdrm),
      .cfg_prof_xoff      (cfg_prof_xoff),
      .cfg_prof_xon       (cfg_prof_xon),
      .cfg_pg_prof        (cfg_pg_prof),
      .cfg_q_alpha        (cfg_q_alpha),
      .cfg_q_mark         (cfg_q_mark),
      .cfg_copy_reserve   (cfg_copy_reserve),
      .cfg_copy_xoff      (cfg_copy_xoff),
      .cfg_copy_xon       (cfg_copy_xon),
      .cfg_cal_port       (cfg_cal_port),
      .cfg_cal_len        (cfg_cal_len),
      .cfg_cal_load       (cfg_cal_load),
      .cfg_q_quantum      (cfg_q_quantum),
      .cfg_g_quantum      (cfg_g_quantum),
      .cfg_apply          (cfg_apply),
      .cfg_wd_enable      (cfg_wd_enable),
      .cfg_wd_detect      (cfg_wd_detect),
      .cfg_wd_restore     (cfg_wd_restore),
      .cfg_wd_timebase    (cfg_wd_timebase),
      .evt_q_drop         (evt_q_drop),
      .evt_q_flush_drop   (evt_q_flush_drop),
      .evt_q_mark         (evt_q_mark),
      .evt_malformed      (evt_malformed),
      .evt_lossless_drop  (evt_lossless_drop),
      .evt_copy_drop      (evt_copy_drop),
      .evt_q_storm        (evt_q_storm),
      .evt_q_restore      (evt_q_restore),
      .evt_credit_overflow(evt_credit_overflow),
      .stat_shared_used   (stat_shared_used),
      .stat_free_cells    (stat_free_cells)
  );

  // ==========================================================================
  // Counter model
  // ==========================================================================
  longint                 count          [NUM_COUNTERS];
  logic   [NUM_PORTS-1:0] overflow_flags;
  longint                 cycle;
  int                     errors;
  longint                 reads;
  longint                 clears;
  longint                 raced;

  // Model values at the first access cycle of the current transfer
  bit                     penable_before;
  longint                 expected_read;
  logic   [NUM_PORTS-1:0] expected_flags;

  function automatic void error(string message);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR: %s", cycle, message);
  endfunction

  function automatic int counter_at(logic [15:0] addr);
    int word = addr[15:2];
    int base;
    for (int kind = 0; kind < 4; kind++) begin
      base = (REG_Q_DROPS + kind * 16'h0400) >> 2;
      if (word >= base && word < base + NUM_QUEUES) return kind * NUM_QUEUES + word - base;
    end
    if (word == REG_MALFORMED_DROPS >> 2) return COUNTER_MALFORMED;
    if (word == REG_LOSSLESS_DROPS >> 2) return COUNTER_LOSSLESS;
    if (word == REG_COPY_DROPS >> 2) return COUNTER_COPY;
    return -1;
  endfunction

  function automatic logic [15:0] counter_addr(int index);
    if (index == COUNTER_MALFORMED) return REG_MALFORMED_DROPS;
    if (index == COUNTER_LOSSLESS) return REG_LOSSLESS_DROPS;
    if (index == COUNTER_COPY) return REG_COPY_DROPS;
    return 16'(REG_Q_DROPS + (index / NUM_QUEUES) * 16'h0400 + (index % NUM_QUEUES) * 4);
  endfunction

  function automatic int increments(int index);
    int q = index % NUM_QUEUES;
    if (index == COUNTER_MALFORMED) return evt_malformed;
    if (index == COUNTER_LOSSLESS) return evt_lossless_drop;
    if (index == COUNTER_COPY) return evt_copy_drop;
    case (index / NUM_QUEUES)
      KIND_DROPS:  return evt_q_drop[q] + evt_q_flush_drop[q];
      KIND_MARKS:  return evt_q_mark[q];
      KIND_STORMS: return evt_q_storm[q];
      default:     return evt_q_restore[q];
    endcase
  endfunction

  // Events and accesses of the cycle that ends at this edge
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      foreach (count[i]) count[i] = 0;
      overflow_flags = '0;
      penable_before = penable;
    end else begin
      automatic int target = -1;
      automatic bit first = psel && penable && !penable_before;
      penable_before = penable;
      if (first) target = counter_at(paddr);
      if (first && target >= 0 && !pwrite) expected_read = count[target];
      if (first && paddr[15:2] == REG_CREDIT_OVERFLOW[15:2] && !pwrite)
        expected_flags = overflow_flags;

      foreach (count[i]) begin
        automatic int add = increments(i);
        if (first && i == target && pwrite) begin
          count[i] = 0;
          if (add != 0) raced++;
        end else begin
          count[i] += add;
          if (count[i] > COUNT_MAX) count[i] = COUNT_MAX;
        end
      end

      if (first && paddr[15:2] == REG_CREDIT_OVERFLOW[15:2] && pwrite)
        overflow_flags &= ~(NUM_PORTS'(pwdata & {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}},
                                                 {8{pstrb[0]}}}));
      overflow_flags |= evt_credit_overflow;
    end
  end

  // ==========================================================================
  // APB master
  // ==========================================================================
  // Outputs change 200 ps after a rising edge and inputs are taken at the
  // falling edge, so neither meets the slave's flops in one time step
  task automatic access (input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strobe, output logic [31:0] rdata, output bit err,
                         output int wait_states);
    bit ready;
    int cycles = 0;
    #(DRIVE_DELAY);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strobe : 4'h0;
    pprot   = 3'($urandom);
    @(posedge clk);
    #(DRIVE_DELAY);
    penable = 1'b1;
    do begin
      @(negedge clk);
      ready = pready;
      rdata = prdata;
      err   = pslverr;
      @(posedge clk);
      cycles++;
    end while (!ready && cycles < TIMEOUT);
    wait_states = cycles - 1;
    if (!ready) error($sformatf("access to %h timed out", addr));
    else if (wait_states != 1)
      error($sformatf("access to %h took %0d wait states, not 1", addr, wait_states));
    #(DRIVE_DELAY);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // A read whose first access cycle is counted by the model is checked
  // against the model's value at that cycle
  task automatic read_check(int index);
    logic [31:0] data;
    bit          err;
    int          wait_states;
    access (1'b0, counter_addr(index), 32'h0, 4'h0, data, err, wait_states);
    reads++;
    if (err) error($sformatf("read of counter %0d got PSLVERR", index));
    else if (data !== 32'(expected_read))
      error($sformatf(
            "counter %0d at %h read %0d, expected %0d",
            index,
            counter_addr(
                index
            ),
            data,
            expected_read
            ));
  endtask

  task automatic clear(int index);
    logic [31:0] data;
    bit          err;
    int          wait_states;
    access (1'b1, counter_addr(index), 32'($urandom), 4'($urandom), data, err, wait_states);
    clears++;
    if (err) error($sformatf("clear of counter %0d got PSLVERR", index));
  endtask

  task automatic read_flags();
    logic [31:0] data;
    bit          err;
    int          wait_states;
    access (1'b0, REG_CREDIT_OVERFLOW, 32'h0, 4'h0, data, err, wait_states);
    if (err || data !== 32'(expected_flags))
      error($sformatf("CREDIT_OVERFLOW read %h, expected %h", data, expected_flags));
  endtask

  task automatic check_all(string phase);
    int errors_before = errors;
    for (int i = 0; i < NUM_COUNTERS; i++) read_check(i);
    read_flags();
    $display("%s: %0d counters read, %0d mismatches", phase, NUM_COUNTERS, errors - errors_before);
  endtask

  // ==========================================================================
  // Event sources
  // ==========================================================================
  typedef enum int {
    EVENTS_NONE,
    EVENTS_ALL,
    EVENTS_RANDOM,
    EVENTS_ONE,
    EVENTS_QUEUE
  } events_e;

  events_e events_mode;
  int      events_percent;
  int      events_index;

  function automatic logic [NUM_QUEUES-1:0] queue_bits();
    logic [NUM_QUEUES-1:0] bits;
    case (events_mode)
      EVENTS_ALL: return '1;
      EVENTS_RANDOM: begin
        for (int q = 0; q < NUM_QUEUES; q++) bits[q] = ($urandom % 100) < events_percent;
        return bits;
      end
      default: return '0;
    endcase
  endfunction

  function automatic logic random_bit();
    if (events_mode == EVENTS_ALL) return 1'b1;
    if (events_mode == EVENTS_RANDOM) return ($urandom % 100) < events_percent;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    #(DRIVE_DELAY);
    evt_q_drop          = queue_bits();
    evt_q_flush_drop    = queue_bits();
    evt_q_mark          = queue_bits();
    evt_q_storm         = queue_bits();
    evt_q_restore       = queue_bits();
    evt_malformed       = random_bit();
    evt_lossless_drop   = random_bit();
    evt_copy_drop       = random_bit();
    evt_credit_overflow = '0;
    for (int p = 0; p < NUM_PORTS; p++) evt_credit_overflow[p] = random_bit();
    if (events_mode == EVENTS_ONE) evt_q_drop[events_index] = 1'b1;
    if (events_mode == EVENTS_QUEUE) begin
      evt_q_drop[events_index]       = 1'b1;
      evt_q_flush_drop[events_index] = 1'b1;
      evt_q_mark[events_index]       = 1'b1;
      evt_q_storm[events_index]      = 1'b1;
      evt_q_restore[events_index]    = 1'b1;
    end
    stat_shared_used = CNT_W'(cycle);
    stat_free_cells  = CNT_W'(~cycle);
  end

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic apply_reset();
    #(DRIVE_DELAY);
    rst_n = 1'b0;
    wait_cycles(5);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
  endtask

  // Reads and clears of random counters, back to back, against events
  task automatic race(longint cycles, int clear_percent);
    longint stop = cycle + cycles;
    while (cycle < stop) begin
      int index = $urandom % NUM_COUNTERS;
      if (($urandom % 100) < clear_percent) clear(index);
      else read_check(index);
      if (($urandom % 8) == 0) read_flags();
      if (($urandom % 16) == 0) begin
        logic [31:0] data;
        bit          err;
        int          wait_states;
        access (1'b1, REG_CREDIT_OVERFLOW, 32'($urandom), 4'($urandom), data, err, wait_states);
      end
    end
  endtask

  // One counter read and cleared at every offset around a single event
  task automatic single_events();
    int index = 3;
    events_mode = EVENTS_NONE;
    wait_cycles(4);
    for (int offset = -3; offset <= 3; offset++) begin
      fork
        begin
          wait_cycles(3 + offset);
          #(DRIVE_DELAY * 2);
          events_mode  = EVENTS_ONE;
          events_index = index;
          @(posedge clk);
          #(DRIVE_DELAY * 2);
          events_mode = EVENTS_NONE;
        end
        begin
          wait_cycles(2);
          if (offset % 2 == 0) read_check(index);
          else clear(index);
        end
      join
      wait_cycles(4);
      read_check(index);
    end
  endtask

  // Every counter of one queue counts in every cycle while no other queue
  // has a pending count, so the drain head comes back to it as soon as it
  // can. A one-segment counter then drains it every other cycle, and each
  // drain adds to the word written two cycles before.
  task automatic queue_stream(int index, int cycles);
    events_mode = EVENTS_NONE;
    wait_cycles(4 * NUM_QUEUES + 64);
    #(DRIVE_DELAY * 2);
    events_index = index;
    events_mode  = EVENTS_QUEUE;
    wait_cycles(cycles);
    #(DRIVE_DELAY * 2);
    events_mode = EVENTS_NONE;
    wait_cycles(4 * NUM_QUEUES + 64);
    for (int kind = 0; kind < 4; kind++) read_check(kind * NUM_QUEUES + index);
  endtask

  // Counters of one queue loaded just below the maximum, then driven past it
  task automatic queue_saturation(int index, longint below);
    queue_stream(index, 64);
    load_counters(index, COUNT_MAX - below);
    for (int kind = 0; kind < 4; kind++) read_check(kind * NUM_QUEUES + index);
    queue_stream(index, 200);
    for (int kind = 0; kind < 4; kind++) begin
      if (count[kind*NUM_QUEUES+index] != COUNT_MAX)
        error($sformatf(
              "counter %0d model at %0d, not the maximum",
              kind * NUM_QUEUES + index,
              count[kind*NUM_QUEUES+index]
              ));
      clear(kind * NUM_QUEUES + index);
    end
  endtask

  // The load goes into the RAM words, this model and the bound checkers
  if (NUM_QUEUES <= 32) begin : g_load
    task automatic load(int index, logic [31:0] value);
      dut.u_events.u_traffic.u_ram.g_flop.mem_reg[index]  = {value, value};
      dut.u_events.u_watchdog.u_ram.g_flop.mem_reg[index] = {value, value};
      for (int kind = 0; kind < 2; kind++) begin
        dut.u_events.u_traffic.u_chk.count[kind][index]  = value;
        dut.u_events.u_watchdog.u_chk.count[kind][index] = value;
      end
    endtask
  end else begin : g_load
    task automatic load(int index, logic [31:0] value);
      error($sformatf("no counter load for %0d queues, value %h at %0d", NUM_QUEUES, value, index));
    endtask
  end

  task automatic load_counters(int index, longint value);
    wait_cycles(4 * NUM_QUEUES + 64);
    @(negedge clk);
    g_load.load(index, 32'(value));
    for (int kind = 0; kind < 4; kind++) count[kind*NUM_QUEUES+index] = value;
  endtask

  initial begin : main
    longint window = 20000;
    void'($value$plusargs("WINDOW=%d", window));
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = '0;
    pwdata      = '0;
    pstrb       = '0;
    pprot       = '0;
    rst_n       = 1'b0;
    events_mode = EVENTS_NONE;
    $display("tb_csr: %0d queues, %0d counters", NUM_QUEUES, NUM_COUNTERS);
    apply_reset();
    check_all("after reset");

    // Every event input high in every cycle
    events_mode = EVENTS_ALL;
    race(window, 10);
    events_mode = EVENTS_NONE;
    wait_cycles(2);
    check_all("every event in every cycle");

    // Events on about a third of the inputs, with more clears
    events_mode    = EVENTS_RANDOM;
    events_percent = 30;
    race(window, 30);
    events_mode = EVENTS_NONE;
    wait_cycles(2);
    check_all("random events");

    // A single event against reads and clears at each offset
    single_events();
    check_all("single events");

    // Reset under full traffic, then a read in the first cycle after it
    events_mode = EVENTS_ALL;
    wait_cycles(100 + $urandom % 100);
    apply_reset();
    read_check(0);
    race(window / 4, 10);
    events_mode = EVENTS_NONE;
    wait_cycles(2);
    check_all("after a reset under traffic");

    // One queue counting alone, then past the maximum
    if (NUM_QUEUES <= 32) begin
      queue_stream(NUM_QUEUES - 2, 400);
      queue_saturation(NUM_QUEUES - 2, 40);
      check_all("one queue counting alone");
    end

    $display("tb_csr: %0d reads, %0d clears, %0d increments lost to a clear in its cycle", reads,
             clears, raced);
    rp_cover_pkg::report();
    if (reads == 0 || clears == 0 || raced == 0) error("reads, clears or races did not happen");
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $error("tb_csr failed");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
