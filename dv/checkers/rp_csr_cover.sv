// ============================================================================
// rp_csr_cover.sv : register and counter cover points
// ============================================================================

`include "rp_tm_defs.vh"

module rp_csr_cover #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 s_apb_psel,
    input logic                                 s_apb_penable,
    input logic                                 s_apb_pwrite,
    input logic [           `RP_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [           `RP_APB_DATA_W-1:0] s_apb_prdata,
    input logic                                 s_apb_pready,
    input logic                                 s_apb_pslverr,
    input logic [NUM_PORTS*QUEUES_PER_PORT-1:0] evt_q_drop,
    input logic [NUM_PORTS*QUEUES_PER_PORT-1:0] evt_q_flush_drop,
    input logic [                NUM_PORTS-1:0] evt_credit_overflow
);

  // Shared width table, not every entry is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_SIZES = 16'h0004;
  localparam logic [15:0] ADDR_SHARED_USED = 16'h0050;
  localparam logic [15:0] ADDR_FREE_CELLS = 16'h0054;
  localparam logic [15:0] ADDR_BLOCK_COUNTERS = 16'h0040;
  localparam logic [15:0] ADDR_CREDIT_OVERFLOW = 16'h004C;
  localparam logic [15:0] ADDR_Q_DROPS = 16'h2000;
  localparam logic [15:0] ADDR_Q_COUNTERS_END = 16'h3000;
  localparam RECENT = 16;

  // ==========================================================================
  // Access decode
  // ==========================================================================
  logic [      15:0] word_addr;
  logic              access;
  logic              done;
  logic              read_only;
  logic              counter;
  logic              q_drops;
  logic [GQ_W+1-1:0] drops_queue;

  assign word_addr = {s_apb_paddr[15:2], 2'b00};
  assign access = s_apb_psel && s_apb_penable && !s_apb_pready;
  assign done = s_apb_psel && s_apb_penable && s_apb_pready;
  assign read_only = word_addr == ADDR_ID || word_addr == ADDR_SIZES ||
      word_addr == ADDR_SHARED_USED || word_addr == ADDR_FREE_CELLS;
  assign q_drops = word_addr >= ADDR_Q_DROPS && word_addr < ADDR_Q_DROPS + 16'(4 * NUM_QUEUES);
  assign drops_queue = (GQ_W + 1)'((word_addr - ADDR_Q_DROPS) >> 2);
  assign counter = (word_addr >= ADDR_BLOCK_COUNTERS && word_addr < ADDR_BLOCK_COUNTERS + 16'd12) ||
      (word_addr >= ADDR_Q_DROPS && word_addr < ADDR_Q_COUNTERS_END);

  // Queues with a drop in the last few cycles, whose pending count is
  // probably still waiting for the drain
  logic [NUM_QUEUES-1:0] recent_drops[RECENT];
  logic [NUM_QUEUES-1:0] recent_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < RECENT; i++) recent_drops[i] <= '0;
    end else begin
      recent_drops[0] <= evt_q_drop;
      for (int i = 1; i < RECENT; i++) recent_drops[i] <= recent_drops[i-1];
    end
  end

  always_comb begin
    recent_any = '0;
    for (int i = 0; i < RECENT; i++) recent_any |= recent_drops[i];
  end

  // Setup phase seen in reset, completed after it
  logic setup_in_reset;

  always_ff @(posedge clk) begin
    if (!rst_n && s_apb_psel && !s_apb_penable) setup_in_reset <= 1'b1;
    else if (done || !s_apb_psel) setup_in_reset <= 1'b0;
  end

  // ==========================================================================
  // Errors
  // ==========================================================================
  cp_pslverr_read :
  cover property (@(posedge clk) disable iff (!rst_n) done && s_apb_pslverr && !s_apb_pwrite)
    rp_cover_pkg::hit("cp_pslverr_read");

  cp_pslverr_write_read_only :
  cover property (@(posedge clk) disable iff (!rst_n)
      done && s_apb_pslverr && s_apb_pwrite && read_only)
    rp_cover_pkg::hit("cp_pslverr_write_read_only");

  cp_pslverr_write_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n)
      done && s_apb_pslverr && s_apb_pwrite && !read_only && !setup_in_reset)
    rp_cover_pkg::hit("cp_pslverr_write_unmapped");

  cp_pslverr_setup_in_reset :
  cover property (@(posedge clk) rst_n && done && s_apb_pslverr && setup_in_reset)
    rp_cover_pkg::hit("cp_pslverr_setup_in_reset");

  // ==========================================================================
  // Counters
  // ==========================================================================
  cp_counter_read_meets_event :
  cover property (@(posedge clk) disable iff (!rst_n)
      access && !s_apb_pwrite && q_drops && evt_q_drop[drops_queue])
    rp_cover_pkg::hit("cp_counter_read_meets_event");

  cp_counter_clear_meets_event :
  cover property (@(posedge clk) disable iff (!rst_n)
      access && s_apb_pwrite && q_drops && evt_q_drop[drops_queue])
    rp_cover_pkg::hit("cp_counter_clear_meets_event");

  cp_counter_read_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
      access && !s_apb_pwrite && q_drops && recent_any[drops_queue])
    rp_cover_pkg::hit("cp_counter_read_pending");

  cp_counter_clear_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
      access && s_apb_pwrite && q_drops && recent_any[drops_queue])
    rp_cover_pkg::hit("cp_counter_clear_pending");

  cp_counter_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      done && !s_apb_pwrite && !s_apb_pslverr && counter && s_apb_prdata == '1)
    rp_cover_pkg::hit("cp_counter_saturated");

  cp_drops_two_events :
  cover property (@(posedge clk) disable iff (!rst_n) (evt_q_drop & evt_q_flush_drop) != '0)
    rp_cover_pkg::hit("cp_drops_two_events");

  cp_drops_several_queues :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(
      evt_q_drop
  ) >= 2)
    rp_cover_pkg::hit("cp_drops_several_queues");

  cp_overflow_meets_clear :
  cover property (@(posedge clk) disable iff (!rst_n)
      access && s_apb_pwrite && word_addr == ADDR_CREDIT_OVERFLOW && evt_credit_overflow != '0)
    rp_cover_pkg::hit("cp_overflow_meets_clear");

  cp_credit_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) evt_credit_overflow != '0)
    rp_cover_pkg::hit("cp_credit_overflow");

endmodule

bind rp_csr rp_csr_cover #(
    .NUM_PORTS      (NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT),
    .CLASS_GROUPS   (CLASS_GROUPS),
    .NUM_CELLS      (NUM_CELLS),
    .COPY_ENTRIES   (COPY_ENTRIES)
) u_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_apb_psel         (s_apb_psel),
    .s_apb_penable      (s_apb_penable),
    .s_apb_pwrite       (s_apb_pwrite),
    .s_apb_paddr        (s_apb_paddr),
    .s_apb_prdata       (s_apb_prdata),
    .s_apb_pready       (s_apb_pready),
    .s_apb_pslverr      (s_apb_pslverr),
    .evt_q_drop         (evt_q_drop),
    .evt_q_flush_drop   (evt_q_flush_drop),
    .evt_credit_overflow(evt_credit_overflow)
);
