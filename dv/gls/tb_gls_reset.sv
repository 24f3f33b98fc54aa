// ============================================================================
// tb_gls_reset.sv : netlist leaves reset from X with known outputs
// ============================================================================

`timescale 1ns / 1ps

`include "rp_tm_defs.vh"

module tb_gls_reset;

  localparam int NUM_PORTS = 18;
  localparam int QUEUES_PER_PORT = 8;
  localparam int NUM_CELLS = 16384;
  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int DEST_W = 1 << PORT_W;
  localparam int XOFF_W = NUM_PORTS * `RP_NUM_PRIO;

  localparam real HALF_PERIOD = 1.3;
  localparam realtime DRIVE_DELAY = 200ps;
  localparam int RESET_CYCLES = 16;
  localparam int IDLE_CYCLES = 2000;
  localparam int APB_TIMEOUT = 64;
  localparam bit [15:0] REG_ID = 16'h0000;
  localparam int MAX_REPORTS = 40;

  // ==========================================================================
  // Ports
  // ==========================================================================
  logic                                 clk;
  logic                                 rst_n;
  logic                                 s_enq_valid;
  wire                                  s_enq_ready;
  logic   [              `RP_LEN_W-1:0] s_enq_length;
  logic   [                 PORT_W-1:0] s_enq_port;
  logic   [             `RP_PRIO_W-1:0] s_enq_prio;
  logic   [                 DEST_W-1:0] s_enq_dest;
  logic   [         `RP_QUEUE_IN_W-1:0] s_enq_queue;
  wire                                  m_grant_valid;
  logic                                 m_grant_ready;
  wire    [      $clog2(NUM_CELLS)-1:0] m_grant_cell;
  wire                                  m_grant_first;
  wire                                  m_grant_last;
  wire                                  m_grant_drop;
  wire                                  m_deq_valid;
  logic                                 m_deq_ready;
  wire    [      $clog2(NUM_CELLS)-1:0] m_deq_cell;
  wire    [                 PORT_W-1:0] m_deq_port;
  wire    [$clog2(QUEUES_PER_PORT)-1:0] m_deq_queue;
  wire                                  m_deq_first;
  wire                                  m_deq_last;
  wire    [            `RP_BYTES_W-1:0] m_deq_bytes;
  wire                                  m_deq_mark;
  logic   [              NUM_PORTS-1:0] credit_return;
  logic   [                 XOFF_W-1:0] pause_rx;
  wire    [                 XOFF_W-1:0] xoff_tx;
  wire                                  stat_sched_eval;
  logic                                 s_apb_psel;
  logic                                 s_apb_penable;
  logic                                 s_apb_pwrite;
  logic   [         `RP_APB_ADDR_W-1:0] s_apb_paddr;
  logic   [         `RP_APB_DATA_W-1:0] s_apb_pwdata;
  logic   [                        3:0] s_apb_pstrb;
  logic   [                        2:0] s_apb_pprot;
  wire    [         `RP_APB_DATA_W-1:0] s_apb_prdata;
  wire                                  s_apb_pready;
  wire                                  s_apb_pslverr;

  int                                   errors;
  longint                               bits_checked;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  rp_tm dut (.*);

  // ==========================================================================
  // Clock
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  function automatic void fail(input string text);
    errors++;
    if (errors <= MAX_REPORTS) $error("%s", text);
  endfunction

  // Every bit of a control output must be 0 or 1.
  function automatic void check_known(input string name, input logic [255:0] value, input int width,
                                      input string phase);
    for (int i = 0; i < width; i++) begin
      bits_checked++;
      if (value[i] !== 1'b0 && value[i] !== 1'b1) begin
        fail($sformatf("%s: %s[%0d] is %b at %0t", phase, name, i, value[i], $time));
      end
    end
  endfunction

  function automatic void check_control(input string phase);
    check_known("s_enq_ready", 256'(s_enq_ready), 1, phase);
    check_known("m_grant_valid", 256'(m_grant_valid), 1, phase);
    check_known("m_deq_valid", 256'(m_deq_valid), 1, phase);
    check_known("xoff_tx", 256'(xoff_tx), XOFF_W, phase);
    check_known("stat_sched_eval", 256'(stat_sched_eval), 1, phase);
    check_known("s_apb_prdata", 256'(s_apb_prdata), `RP_APB_DATA_W, phase);
    check_known("s_apb_pready", 256'(s_apb_pready), 1, phase);
    check_known("s_apb_pslverr", 256'(s_apb_pslverr), 1, phase);
  endfunction

  // Outputs held low while rst_n is low
  function automatic void check_low(input string name, input logic [255:0] value, input int width);
    for (int i = 0; i < width; i++) begin
      if (value[i] !== 1'b0) fail($sformatf("in reset: %s[%0d] is %b", name, i, value[i]));
    end
  endfunction

  function automatic void check_held_idle();
    check_low("s_enq_ready", 256'(s_enq_ready), 1);
    check_low("m_grant_valid", 256'(m_grant_valid), 1);
    check_low("m_deq_valid", 256'(m_deq_valid), 1);
    check_low("xoff_tx", 256'(xoff_tx), XOFF_W);
    check_low("stat_sched_eval", 256'(stat_sched_eval), 1);
    check_low("s_apb_pready", 256'(s_apb_pready), 1);
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Inputs are driven from time 0. Nothing inside the netlist or the RAM
  // models is given a start value.
  initial begin
    int wait_cycles;

    errors        = 0;
    bits_checked  = 0;
    rst_n         = 1'b0;
    s_enq_valid   = 1'b0;
    s_enq_length  = '0;
    s_enq_port    = '0;
    s_enq_prio    = '0;
    s_enq_dest    = '0;
    s_enq_queue   = '0;
    m_grant_ready = 1'b1;
    m_deq_ready   = 1'b1;
    credit_return = '0;
    pause_rx      = '0;
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite  = 1'b0;
    s_apb_paddr   = '0;
    s_apb_pwdata  = '0;
    s_apb_pstrb   = '0;
    s_apb_pprot   = '0;

    // Reset from X
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    check_held_idle();
    check_control("last reset cycle");
    @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;

    // Idle after reset
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_control($sformatf("cycle %0d after reset", cycle));
    end

    // One APB read
    @(posedge clk);
    #(DRIVE_DELAY);
    s_apb_psel  = 1'b1;
    s_apb_paddr = REG_ID;
    @(posedge clk);
    #(DRIVE_DELAY);
    s_apb_penable = 1'b1;
    wait_cycles   = 0;
    do begin
      @(negedge clk);
      check_control("APB read");
      wait_cycles++;
    end while (s_apb_pready !== 1'b1 && wait_cycles < APB_TIMEOUT);
    if (s_apb_pready !== 1'b1) fail("APB read of ID never completed");
    @(posedge clk);
    #(DRIVE_DELAY);
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
    repeat (4) begin
      @(negedge clk);
      check_control("after APB read");
    end

    $display("checked %0d output bits, %0d unknown or wrong", bits_checked, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
