// ============================================================================
// rp_sched.v : port calendar and hierarchical DRR scheduler
// ============================================================================
`include "rp_tm_defs.vh"

module rp_sched #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    input  wire                                               clk,
    input  wire                                               rst_n,
    input  wire [              NUM_PORTS*QUEUES_PER_PORT-1:0] q_head_valid,
    input  wire [              NUM_PORTS*QUEUES_PER_PORT-1:0] q_nonempty,
    input  wire [              NUM_PORTS*QUEUES_PER_PORT-1:0] q_inflight,
    input  wire [    NUM_PORTS*QUEUES_PER_PORT*`RP_LEN_W-1:0] q_head_len,
    input  wire [                              NUM_PORTS-1:0] port_ctx_one,
    input  wire [                              NUM_PORTS-1:0] port_ctx_two,
    input  wire [                              NUM_PORTS-1:0] port_credit,
    input  wire [              NUM_PORTS*QUEUES_PER_PORT-1:0] q_paused,
    input  wire [              NUM_PORTS*QUEUES_PER_PORT-1:0] q_dropmode,
    output wire                                               pick_valid,
    output wire [      $clog2(NUM_PORTS*QUEUES_PER_PORT)-1:0] pick_queue,
    output wire                                               stat_sched_eval,
    input  wire [        `RP_CAL_SLOTS*$clog2(NUM_PORTS)-1:0] cfg_cal_port,
    input  wire [                                `RP_CAL_W:0] cfg_cal_len,
    input  wire                                               cfg_cal_load,
    input  wire [NUM_PORTS*QUEUES_PER_PORT*`RP_QUANTUM_W-1:0] cfg_q_quantum,
    input  wire [   NUM_PORTS*CLASS_GROUPS*`RP_QUANTUM_W-1:0] cfg_g_quantum,
    input  wire [                              NUM_PORTS-1:0] cfg_apply
);

  // The shared width header defines more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOT_W = (QUEUES_PER_GRP > 1) ? $clog2(QUEUES_PER_GRP) : 1;

  // ==========================================================================
  // Queue and port eligibility
  // ==========================================================================
  wire [NUM_QUEUES-1:0] q_elig = q_head_valid & ~q_inflight & ~q_paused & ~q_dropmode;
  wire [NUM_QUEUES-1:0] q_stoppable = q_inflight & ~q_paused & ~q_dropmode;
  wire [ NUM_PORTS-1:0] port_ready = port_ctx_one & port_credit;
  wire [ NUM_PORTS-1:0] port_picked;
  wire [ NUM_PORTS-1:0] port_stuck;
  wire [ NUM_PORTS-1:0] port_work;

  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      wire [QUEUES_PER_PORT-1:0] elig = q_elig[p*QUEUES_PER_PORT+:QUEUES_PER_PORT];

      // A network-control queue in flight holds its port until the head
      // advance. Its DRR queues would otherwise take the free context and
      // break strict priority.
      wire nc_wait = q_stoppable[p*QUEUES_PER_PORT+NC_QUEUE];
      assign port_work[p] = elig[NC_QUEUE] | (|elig[NC_QUEUE-1:0] & ~port_stuck[p] & ~nc_wait);
    end
  endgenerate

  // ==========================================================================
  // Eligibility summary
  // ==========================================================================
  // A port picked in the previous cycle does not show that pick in port
  // status yet, so it needs both contexts free to count as ready. The
  // calendar registers the summary before its search.
  wire [NUM_PORTS-1:0] port_context = (port_picked & port_ctx_two) | (~port_picked & port_ctx_one);
  wire [NUM_PORTS-1:0] summary_next = port_context & port_credit & port_work;

  // ==========================================================================
  // Stage 1: calendar
  // ==========================================================================
  wire [NUM_PORTS-1:0] port_grant;
  wire                 sel_valid;
  wire [   PORT_W-1:0] sel_port;

  rp_sched_cal #(
      .NUM_PORTS(NUM_PORTS),
      .PORT_W   (PORT_W)
  ) u_cal (
      .clk         (clk),
      .rst_n       (rst_n),
      .elig_next   (summary_next),
      .cfg_cal_port(cfg_cal_port),
      .cfg_cal_len (cfg_cal_len),
      .cfg_cal_load(cfg_cal_load),
      .eval        (stat_sched_eval),
      .grant       (port_grant),
      .sel_valid   (sel_valid),
      .sel_port    (sel_port)
  );

  // ==========================================================================
  // DRR steps and picks
  // ==========================================================================
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     NUM_QUEUES*`RP_DEFICIT_W-1:0] q_deficit;
  wire [     NUM_GROUPS*`RP_DEFICIT_W-1:0] g_deficit;
  wire [     NUM_QUEUES*`RP_QUANTUM_W-1:0] q_quantum;
  wire [     NUM_GROUPS*`RP_QUANTUM_W-1:0] g_quantum;
  wire [              NUM_PORTS*GRP_W-1:0] g_ptr;
  wire [NUM_PORTS*CLASS_GROUPS*SLOT_W-1:0] q_ptr;
  /* verilator lint_on UNUSEDSIGNAL */

  rp_sched_drr #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .PORT_W         (PORT_W),
      .GQ_W           (GQ_W),
      .GRP_W          (GRP_W),
      .SLOT_W         (SLOT_W)
  ) u_drr (
      .clk          (clk),
      .rst_n        (rst_n),
      .eval         (stat_sched_eval),
      .grant        (port_grant),
      .sel_valid    (sel_valid),
      .sel_port     (sel_port),
      .q_elig       (q_elig),
      .q_stoppable  (q_stoppable),
      .q_nonempty   (q_nonempty),
      .q_head_len   (q_head_len),
      .port_ready   (port_ready),
      .cfg_q_quantum(cfg_q_quantum),
      .cfg_g_quantum(cfg_g_quantum),
      .cfg_apply    (cfg_apply),
      .pick_valid   (pick_valid),
      .pick_queue   (pick_queue),
      .port_picked  (port_picked),
      .port_stuck   (port_stuck),
      .q_deficit    (q_deficit),
      .g_deficit    (g_deficit),
      .q_quantum    (q_quantum),
      .g_quantum    (g_quantum),
      .g_ptr        (g_ptr),
      .q_ptr        (q_ptr)
  );

endmodule
