// ============================================================================
// rp_qmgr_flush.v : list detach, drop-mode appends and drop events
// ============================================================================
`include "rp_tm_defs.vh"

module rp_qmgr_flush #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    clk,
    rst_n,
    det_request,
    head_qd,
    pkt_count,
    cell_count,
    app_drop_fire,
    app_dec,
    s_app_queue,
    s_app_qd,
    app_cells,
    det_grant,
    det_take_drop,
    m_det_valid,
    m_det_ready,
    m_det_qd,
    m_det_count,
    erf_valid,
    erf_queue,
    erf_cells,
    evt_q_flush_drop
);

  // The shared width header defines more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "rp_qmgr_func.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  // verilog_format: off
  input  wire                        clk;
  input  wire                        rst_n;

  // queue state
  input  wire [NUM_QUEUES-1:0]       det_request;
  input  wire [NUM_QUEUES*QD_W-1:0]  head_qd;
  input  wire [NUM_QUEUES*CNT_W-1:0] pkt_count;
  input  wire [NUM_QUEUES*CNT_W-1:0] cell_count;

  // drop-mode append
  input  wire                        app_drop_fire;
  input  wire [NUM_QUEUES-1:0]       app_dec;
  input  wire [GQ_W-1:0]             s_app_queue;
  input  wire [QD_W-1:0]             s_app_qd;
  input  wire [`RP_NCELL_W-1:0]      app_cells;

  // detach
  output wire [NUM_QUEUES-1:0]       det_grant;
  output wire                        det_take_drop;
  output wire                        m_det_valid;
  input  wire                        m_det_ready;
  output wire [QD_W-1:0]             m_det_qd;
  output wire [CNT_W-1:0]            m_det_count;

  // egress release and events
  output wire                        erf_valid;
  output wire [GQ_W-1:0]             erf_queue;
  output wire [CNT_W-1:0]            erf_cells;
  output wire [NUM_QUEUES-1:0]       evt_q_flush_drop;
  // verilog_format: on

  localparam [NUM_QUEUES-1:0] QUEUE_ONE = {{(NUM_QUEUES - 1) {1'b0}}, 1'b1};
  localparam [CNT_W-1:0] COUNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // Detach
  // ==========================================================================
  reg                   det_valid_reg;
  reg  [      QD_W-1:0] det_qd_reg;
  reg  [     CNT_W-1:0] det_count_reg;
  reg                   erf_valid_reg;
  reg  [      GQ_W-1:0] erf_queue_reg;
  reg  [     CNT_W-1:0] erf_cells_reg;
  reg  [NUM_QUEUES-1:0] evt_flush_drop_reg;

  reg  [      GQ_W-1:0] drop_queue_reg;
  reg  [     CNT_W-1:0] drop_left_reg;

  // A flush waits until the drops of the previous one have been counted
  wire                  drop_busy = |drop_left_reg;
  wire                  det_free = ~det_valid_reg | m_det_ready;
  wire                  det_any = |det_request;
  wire                  det_load_flush = det_free & det_any & ~drop_busy;
  wire                  det_load = det_load_flush | app_drop_fire;
  wire [NUM_QUEUES-1:0] det_pick = first_set(det_request);

  // The pick is empty without a request, so the grant leaves the request OR
  // off the late drop-mode path.
  assign det_grant = det_pick & {NUM_QUEUES{det_free & ~drop_busy}};

  // a flush has the channel before a dropped append
  assign det_take_drop = det_free & ~(det_any & ~drop_busy);

  reg     [ QD_W-1:0] det_pick_qd;
  reg     [CNT_W-1:0] det_pick_count;
  reg     [CNT_W-1:0] det_pick_cells;

  integer             d;
  always @* begin
    det_pick_qd    = {QD_W{1'b0}};
    det_pick_count = {CNT_W{1'b0}};
    det_pick_cells = {CNT_W{1'b0}};
    for (d = 0; d < NUM_QUEUES; d = d + 1) begin
      det_pick_qd    = det_pick_qd | (head_qd[d*QD_W+:QD_W] & {QD_W{det_pick[d]}});
      det_pick_count = det_pick_count | (pkt_count[d*CNT_W+:CNT_W] & {CNT_W{det_pick[d]}});
      det_pick_cells = det_pick_cells | (cell_count[d*CNT_W+:CNT_W] & {CNT_W{det_pick[d]}});
    end
  end

  always @(posedge clk)
    if (!rst_n) det_valid_reg <= 1'b0;
    else if (det_free) det_valid_reg <= det_load;

  always @(posedge clk)
    if (det_load) begin
      det_qd_reg    <= det_load_flush ? det_pick_qd : s_app_qd;
      det_count_reg <= det_load_flush ? det_pick_count : COUNT_ONE;
      erf_queue_reg <= det_load_flush ? encode(det_pick) : s_app_queue;
      erf_cells_reg <= det_load_flush ? det_pick_cells : widen_cells(app_cells);
    end

  always @(posedge clk)
    if (!rst_n) erf_valid_reg <= 1'b0;
    else if (det_load | erf_valid_reg) erf_valid_reg <= det_load;

  // ==========================================================================
  // Drop events
  // ==========================================================================
  // One event per flushed entry, one per cycle. A drop-mode append takes the
  // event slot first, since it must count in the cycle after its handshake.
  wire drop_step = drop_busy & ~app_drop_fire;
  wire [NUM_QUEUES-1:0] drop_dec = (QUEUE_ONE << drop_queue_reg) & {NUM_QUEUES{drop_busy}};

  always @(posedge clk)
    if (!rst_n) drop_left_reg <= {CNT_W{1'b0}};
    else if (det_load_flush | drop_step)
      drop_left_reg <= det_load_flush ? det_pick_count : count_step(drop_left_reg, 1'b0);

  always @(posedge clk) if (det_load_flush) drop_queue_reg <= encode(det_pick);

  always @(posedge clk)
    if (!rst_n) evt_flush_drop_reg <= {NUM_QUEUES{1'b0}};
    else if (app_drop_fire | drop_busy | (|evt_flush_drop_reg))
      evt_flush_drop_reg <= app_drop_fire ? app_dec : drop_dec;

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign m_det_valid      = det_valid_reg;
  assign m_det_qd         = det_qd_reg;
  assign m_det_count      = det_count_reg;
  assign erf_valid        = erf_valid_reg;
  assign erf_queue        = erf_queue_reg;
  assign erf_cells        = erf_cells_reg;
  assign evt_q_flush_drop = evt_flush_drop_reg;

endmodule
