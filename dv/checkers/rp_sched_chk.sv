// ============================================================================
// rp_sched_chk.sv : scheduler pick and DRR state assertions
// ============================================================================
`include "rp_tm_defs.vh"

module rp_sched_chk #(
    parameter NUM_PORTS = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS = 4,
    parameter NUM_CELLS = 16384,
    parameter COPY_ENTRIES = 4096,
    parameter PTR_G_W = (CLASS_GROUPS > 1) ? $clog2(CLASS_GROUPS) : 1,
    parameter PTR_Q_W = (QUEUES_PER_PORT > CLASS_GROUPS) ? $clog2(
        QUEUES_PER_PORT / CLASS_GROUPS
    ) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS*QUEUES_PER_PORT-1:0] q_head_valid,
    // The network-control queue has no deficit to clear when it empties.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [NUM_PORTS*QUEUES_PER_PORT-1:0] q_nonempty,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_PORTS*QUEUES_PER_PORT-1:0] q_inflight,
    input logic [NUM_PORTS*QUEUES_PER_PORT-1:0] q_paused,
    input logic [NUM_PORTS*QUEUES_PER_PORT-1:0] q_dropmode,
    input logic [NUM_PORTS-1:0] port_ctx_one,
    input logic [NUM_PORTS-1:0] port_ctx_two,
    input logic [NUM_PORTS-1:0] port_credit,
    input logic pick_valid,
    input logic [$clog2(NUM_PORTS*QUEUES_PER_PORT)-1:0] pick_queue,
    input logic stat_sched_eval,
    input logic sel_valid,
    input logic [$clog2(NUM_PORTS)-1:0] sel_port,
    input logic [NUM_PORTS*QUEUES_PER_PORT*`RP_QUANTUM_W-1:0] cfg_q_quantum,
    input logic [NUM_PORTS*CLASS_GROUPS*`RP_QUANTUM_W-1:0] cfg_g_quantum,
    input logic [NUM_PORTS-1:0] cfg_apply,
    input logic [NUM_PORTS*QUEUES_PER_PORT*`RP_DEFICIT_W-1:0] q_deficit,
    input logic [NUM_PORTS*CLASS_GROUPS*`RP_DEFICIT_W-1:0] g_deficit,
    input logic [NUM_PORTS*QUEUES_PER_PORT*`RP_QUANTUM_W-1:0] q_quantum,
    input logic [NUM_PORTS*CLASS_GROUPS*`RP_QUANTUM_W-1:0] g_quantum,
    input logic [NUM_PORTS*PTR_G_W-1:0] g_ptr,
    input logic [NUM_PORTS*CLASS_GROUPS*PTR_Q_W-1:0] q_ptr
);

  // The shared width list is included whole, so some entries go unused.
  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DEF_W = `RP_DEFICIT_W;
  localparam QNT_W = `RP_QUANTUM_W;
  localparam MAX_LEN = `RP_MAX_LEN;
  localparam QUANTUM_MAX = (1 << QNT_W) - 1;

  // ==========================================================================
  // Decoded status
  // ==========================================================================
  logic [NUM_QUEUES-1:0] q_elig;
  logic [NUM_QUEUES-1:0] q_wait;
  logic [ NUM_PORTS-1:0] port_any;
  logic [NUM_QUEUES-1:0] q_elig_prev;
  logic [NUM_QUEUES-1:0] q_elig_prev2;
  logic [NUM_QUEUES-1:0] q_wait_prev;
  logic [NUM_QUEUES-1:0] q_wait_prev2;
  logic [    PORT_W-1:0] pick_port;
  logic [     QID_W-1:0] pick_local;
  logic                  pick_prev;
  logic [      GQ_W-1:0] pick_queue_prev;
  logic [    PORT_W-1:0] pick_port_prev;

  assign q_elig = q_head_valid & ~q_inflight & ~q_paused & ~q_dropmode;
  assign q_wait = q_inflight & ~q_paused & ~q_dropmode;

  // A waiting network-control queue leaves only itself to serve.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_any[p] = port_ctx_one[p] & port_credit[p] &
                    (q_elig[p*QUEUES_PER_PORT+NC_QUEUE] |
                     (|q_elig[p*QUEUES_PER_PORT+:NC_QUEUE] &
                      ~q_wait[p*QUEUES_PER_PORT+NC_QUEUE]));
    end
  end

  assign pick_port  = PORT_W'(pick_queue / QUEUES_PER_PORT);
  assign pick_local = QID_W'(pick_queue % QUEUES_PER_PORT);

  // Values sampled in a reset cycle are from before the reset, so checks
  // against them skip one cycle after a reset, or two for the older copy.
  logic [1:0] reset_history;

  always_ff @(posedge clk) reset_history <= {reset_history[0], !rst_n};

  always_ff @(posedge clk) begin
    q_elig_prev     <= q_elig;
    q_elig_prev2    <= q_elig_prev;
    q_wait_prev     <= q_wait;
    q_wait_prev2    <= q_wait_prev;
    pick_prev       <= rst_n & pick_valid;
    pick_queue_prev <= pick_queue;
    pick_port_prev  <= pick_port;
  end

  // ==========================================================================
  // Pick legality
  // ==========================================================================
  a_pick_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      pick_valid
  ) && !$isunknown(
      stat_sched_eval
  ))
  else $error("rp_sched: pick_valid or stat_sched_eval unknown");

  a_pick_queue_known :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> !$isunknown(pick_queue))
  else $error("rp_sched: pick_queue unknown");

  a_pick_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> q_elig[pick_queue])
  else $error("rp_sched: pick of queue %0d that is not eligible", pick_queue);

  a_pick_port_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid |-> port_credit[pick_port] && port_ctx_one[pick_port])
  else $error("rp_sched: pick for port %0d without credit or context", pick_port);

  // Port status shows a pick two cycles late, so back-to-back picks of one
  // port need both contexts free.
  a_pick_context :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid && pick_prev && pick_port_prev == pick_port |-> port_ctx_two[pick_port])
  else $error("rp_sched: second pick for port %0d without a second context", pick_port);

  a_pick_queue_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid && pick_prev |-> pick_queue != pick_queue_prev)
  else $error("rp_sched: queue %0d picked twice within its status latency", pick_queue);

  // The step behind a pick saw the status of two cycles before.
  a_nc_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    reset_history == '0 && pick_valid && pick_local != QID_W'(NC_QUEUE) |->
      !q_elig_prev2[pick_port*QUEUES_PER_PORT+NC_QUEUE])
  else $error("rp_sched: DRR pick on port %0d while network control was eligible", pick_port);

  a_nc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid && pick_local != QID_W'(NC_QUEUE) |->
      !q_wait_prev2[pick_port*QUEUES_PER_PORT+NC_QUEUE])
  else $error("rp_sched: DRR pick on port %0d while network control was in flight", pick_port);

  // ==========================================================================
  // Evaluation
  // ==========================================================================
  // The calendar reads a summary registered from the previous cycle's status.
  logic [NUM_PORTS-1:0] port_any_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) port_any_prev <= '0;
    else port_any_prev <= port_any;
  end

  a_eval_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(|port_any_prev) |-> !stat_sched_eval)
  else $error("rp_sched: evaluation with no eligible port");

  // Every evaluation names a port that was eligible and outside its window.
  // The evaluated port shows in the stage 2 registers a cycle later.
  logic [NUM_PORTS-1:0] port_any_d2;
  logic [NUM_PORTS-1:0] sel_onehot_d1;
  logic [NUM_PORTS-1:0] sel_onehot_d2;
  logic [NUM_PORTS-1:0] sel_onehot_d3;
  wire  [NUM_PORTS-1:0] sel_onehot = sel_valid ? NUM_PORTS'(1) << sel_port : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_any_d2   <= '0;
      sel_onehot_d1 <= '0;
      sel_onehot_d2 <= '0;
      sel_onehot_d3 <= '0;
    end else begin
      port_any_d2   <= port_any_prev;
      sel_onehot_d1 <= sel_onehot;
      sel_onehot_d2 <= sel_onehot_d1;
      sel_onehot_d3 <= sel_onehot_d2;
    end
  end

  a_eval_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(|(sel_onehot & (sel_onehot_d1 | sel_onehot_d2 | sel_onehot_d3))))
  else $error("rp_sched: port %0d evaluated again within 4 cycles", sel_port);

  a_eval_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(sel_onehot & ~port_any_d2)))
  else $error("rp_sched: evaluation of port %0d, which was not eligible", sel_port);

  // A step commits two cycles after its evaluation and shows one cycle later,
  // so without one the DRR state holds, apart from clearing the positive
  // deficit of an empty queue or group. A negative deficit is never cleared.
  logic                    eval_d1;
  logic                    eval_d2;
  logic                    eval_d3;
  logic [$bits(g_ptr)-1:0] g_ptr_prev;
  logic [$bits(q_ptr)-1:0] q_ptr_prev;
  logic [  NUM_QUEUES-1:0] flight_d1;
  logic [  NUM_QUEUES-1:0] flight_d2;
  logic [  NUM_QUEUES-1:0] flight_d3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eval_d1 <= 1'b0;
      eval_d2 <= 1'b0;
      eval_d3 <= 1'b0;
    end else begin
      eval_d1 <= stat_sched_eval;
      eval_d2 <= eval_d1;
      eval_d3 <= eval_d2;
    end
  end

  always_ff @(posedge clk) begin
    g_ptr_prev <= g_ptr;
    q_ptr_prev <= q_ptr;
    flight_d1  <= q_inflight;
    flight_d2  <= flight_d1;
    flight_d3  <= flight_d2;
  end

  a_ptr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    !reset_history[0] && !eval_d3 |-> g_ptr == g_ptr_prev && q_ptr == q_ptr_prev)
  else $error("rp_sched: DRR pointer moved without an evaluation");

  // ==========================================================================
  // Deficits
  // ==========================================================================
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    wire signed [DEF_W-1:0] deficit = q_deficit[q*DEF_W+:DEF_W];

    if ((q % QUEUES_PER_PORT) == NC_QUEUE) begin : g_nc
      a_nc_no_deficit :
      assert property (@(posedge clk) disable iff (!rst_n) deficit == 0)
      else $error("rp_sched: network-control queue %0d holds a deficit", q);
    end else begin : g_drr
      logic signed [DEF_W-1:0] deficit_prev;
      logic                    nonempty_prev;

      always_ff @(posedge clk) begin
        deficit_prev  <= deficit;
        nonempty_prev <= q_nonempty[q];
      end

      a_deficit_low :
      assert property (@(posedge clk) disable iff (!rst_n) deficit > -MAX_LEN)
      else $error("rp_sched: deficit of queue %0d is %0d", q, deficit);

      a_deficit_high :
      assert property (@(posedge clk) disable iff (!rst_n) deficit <= QUANTUM_MAX)
      else $error("rp_sched: deficit of queue %0d is %0d", q, deficit);

      a_deficit_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
        !reset_history[0] && !eval_d3 |-> deficit == deficit_prev ||
                     (deficit == 0 && deficit_prev > 0 && !nonempty_prev))
      else $error("rp_sched: deficit of queue %0d changed without an evaluation", q);

      a_empty_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
        !reset_history[0] && !nonempty_prev && deficit_prev > 0 && !eval_d3 |-> deficit == 0)
      else $error("rp_sched: queue %0d kept a positive deficit while empty", q);

      // A quantum that lifts the deficit above zero is spent in the same step,
      // so a round boundary costs no decision. An in-flight queue cannot be
      // picked, so it is filled alone in the step after its evaluation and
      // then keeps the pointer.
      a_fill_picks :
      assert property (@(posedge clk) disable iff (!rst_n)
        eval_d3 && deficit > deficit_prev && deficit > 0 && !flight_d3[q] |->
          pick_prev && pick_queue_prev == q)
      else $error("rp_sched: queue %0d was given a quantum without a pick", q);
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    localparam FIRST = (g % CLASS_GROUPS) * QUEUES_PER_GRP;
    localparam DRR_QUEUES = (FIRST + QUEUES_PER_GRP > NC_QUEUE) ? NC_QUEUE - FIRST : QUEUES_PER_GRP;
    localparam BASE = (g / CLASS_GROUPS) * QUEUES_PER_PORT + FIRST;

    wire signed  [DEF_W-1:0] deficit = g_deficit[g*DEF_W+:DEF_W];
    logic signed [DEF_W-1:0] deficit_prev;
    logic                    backlog_prev;

    always_ff @(posedge clk) begin
      deficit_prev <= deficit;
      backlog_prev <= |q_nonempty[BASE+:DRR_QUEUES];
    end

    a_group_low :
    assert property (@(posedge clk) disable iff (!rst_n) deficit > -MAX_LEN)
    else $error("rp_sched: deficit of group %0d is %0d", g, deficit);

    a_group_high :
    assert property (@(posedge clk) disable iff (!rst_n) deficit <= QUANTUM_MAX)
    else $error("rp_sched: deficit of group %0d is %0d", g, deficit);

    a_group_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      !reset_history[0] && !eval_d3 |->
        deficit == deficit_prev || (deficit == 0 && deficit_prev > 0 && !backlog_prev))
    else $error("rp_sched: deficit of group %0d changed without an evaluation", g);
  end

  // ==========================================================================
  // Shadow quanta
  // ==========================================================================
  // Active quanta only change by a copy of the shadow set, after an apply
  // request (reset counts as one).
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    localparam QBITS = QUEUES_PER_PORT * QNT_W;
    localparam GBITS = CLASS_GROUPS * QNT_W;
    localparam NC_LSB = NC_QUEUE * QNT_W;

    // The network-control quantum is not held, so it is left out.
    wire  [QBITS-1:0] active_q = q_quantum[p*QBITS+:QBITS];
    wire  [QBITS-1:0] shadow_q = cfg_q_quantum[p*QBITS+:QBITS];
    wire  [QBITS-1:0] drr_bits = ~({{(QBITS - QNT_W) {1'b0}}, {QNT_W{1'b1}}} << NC_LSB);
    wire  [GBITS-1:0] active_g = g_quantum[p*GBITS+:GBITS];
    wire  [GBITS-1:0] shadow_g = cfg_g_quantum[p*GBITS+:GBITS];
    logic [QBITS-1:0] active_q_prev;
    logic [QBITS-1:0] shadow_q_prev;
    logic [GBITS-1:0] active_g_prev;
    logic [GBITS-1:0] shadow_g_prev;
    logic             requested;
    logic             loaded;
    logic             loading;

    always_ff @(posedge clk) begin
      active_q_prev <= active_q;
      shadow_q_prev <= shadow_q;
      active_g_prev <= active_g;
      shadow_g_prev <= shadow_g;
    end

    wire changed = ((active_q & drr_bits) != (active_q_prev & drr_bits)) ||
                   (active_g != active_g_prev);

    // The first copy after reset replaces unknown values, so checks on
    // changes start after it.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        loading <= 1'b0;
        loaded  <= 1'b0;
      end else begin
        loading <= 1'b1;
        loaded  <= loading;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) requested <= 1'b0;
      else if (cfg_apply[p]) requested <= 1'b1;
      else if (changed) requested <= 1'b0;
    end

    a_apply_requested :
    assert property (@(posedge clk) disable iff (!rst_n) loaded && changed |-> requested)
    else $error("rp_sched: quanta of port %0d changed without an apply", p);

    a_apply_value :
    assert property (@(posedge clk) disable iff (!rst_n)
      !reset_history[0] && changed |-> (active_q & drr_bits) == (shadow_q_prev & drr_bits) &&
                  active_g == shadow_g_prev)
    else $error("rp_sched: quanta of port %0d are not the shadow values", p);
  end

endmodule

bind rp_sched rp_sched_chk #(
    .NUM_PORTS      (NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT),
    .CLASS_GROUPS   (CLASS_GROUPS),
    .NUM_CELLS      (NUM_CELLS),
    .COPY_ENTRIES   (COPY_ENTRIES)
) u_chk (.*);
