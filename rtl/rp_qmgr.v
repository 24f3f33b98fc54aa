// ============================================================================
// rp_qmgr.v : per-queue linked lists, append, pick and flush
// ============================================================================
`include "rp_tm_defs.vh"

module rp_qmgr #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    clk,
    rst_n,
    s_app_valid,
    s_app_ready,
    s_app_queue,
    s_app_qd,
    s_app_tail,
    m_ltw_valid,
    m_ltw_ready,
    m_ltw_cell,
    m_ltw_qd,
    m_ctw_valid,
    m_ctw_ready,
    m_ctw_copy,
    m_ctw_qd,
    m_lpf_valid,
    m_lpf_ready,
    m_lpf_cell,
    m_lpf_rsp_valid,
    m_lpf_rsp_data,
    m_cpf_valid,
    m_cpf_ready,
    m_cpf_copy,
    m_cpf_rsp_valid,
    m_cpf_rsp_qd,
    pick_valid,
    pick_queue,
    ps_valid,
    ps_queue,
    ps_qd,
    ps_need_succ,
    ha_valid,
    ha_queue,
    ha_qd,
    erp_valid,
    erp_queue,
    erp_cells,
    erf_valid,
    erf_queue,
    erf_cells,
    m_det_valid,
    m_det_ready,
    m_det_qd,
    m_det_count,
    q_dropmode,
    q_head_valid,
    q_nonempty,
    q_inflight,
    q_head_len,
    q_flush_pending,
    evt_q_flush_drop
);

  // verilator lint_off UNUSEDPARAM
  // The shared width header defines more than this module uses.
  `include "rp_tm_params.vh"
  // verilator lint_on UNUSEDPARAM
  `include "rp_qmgr_func.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  // verilog_format: off
  input  wire                                clk;
  input  wire                                rst_n;

  // append
  input  wire                                s_app_valid;
  output wire                                s_app_ready;
  input  wire [GQ_W-1:0]                     s_app_queue;
  input  wire [QD_W-1:0]                     s_app_qd;
  input  wire [ID_W-1:0]                     s_app_tail;

  // tail link writes
  output wire                                m_ltw_valid;
  input  wire                                m_ltw_ready;
  output wire [CELL_W-1:0]                   m_ltw_cell;
  output wire [QD_W-1:0]                     m_ltw_qd;
  output wire                                m_ctw_valid;
  input  wire                                m_ctw_ready;
  output wire [COPY_W-1:0]                   m_ctw_copy;
  output wire [QD_W-1:0]                     m_ctw_qd;

  // successor prefetch
  output wire                                m_lpf_valid;
  input  wire                                m_lpf_ready;
  output wire [CELL_W-1:0]                   m_lpf_cell;
  input  wire                                m_lpf_rsp_valid;
  input  wire [LINK_W-1:0]                   m_lpf_rsp_data;
  output wire                                m_cpf_valid;
  input  wire                                m_cpf_ready;
  output wire [COPY_W-1:0]                   m_cpf_copy;
  input  wire                                m_cpf_rsp_valid;
  input  wire [QD_W-1:0]                     m_cpf_rsp_qd;

  // pick, packet start and head advance
  input  wire                                pick_valid;
  input  wire [GQ_W-1:0]                     pick_queue;
  output wire                                ps_valid;
  output wire [GQ_W-1:0]                     ps_queue;
  output wire [QD_W-1:0]                     ps_qd;
  output wire                                ps_need_succ;
  input  wire                                ha_valid;
  input  wire [GQ_W-1:0]                     ha_queue;
  input  wire [QD_W-1:0]                     ha_qd;

  // egress releases and detached lists
  output wire                                erp_valid;
  output wire [GQ_W-1:0]                     erp_queue;
  output wire [`RP_NCELL_W-1:0]              erp_cells;
  output wire                                erf_valid;
  output wire [GQ_W-1:0]                     erf_queue;
  output wire [CNT_W-1:0]                    erf_cells;
  output wire                                m_det_valid;
  input  wire                                m_det_ready;
  output wire [QD_W-1:0]                     m_det_qd;
  output wire [CNT_W-1:0]                    m_det_count;

  // queue status
  input  wire [NUM_QUEUES-1:0]               q_dropmode;
  output wire [NUM_QUEUES-1:0]               q_head_valid;
  output wire [NUM_QUEUES-1:0]               q_nonempty;
  output wire [NUM_QUEUES-1:0]               q_inflight;
  output wire [NUM_QUEUES*`RP_LEN_W-1:0]     q_head_len;
  output wire [NUM_QUEUES-1:0]               q_flush_pending;
  output wire [NUM_QUEUES-1:0]               evt_q_flush_drop;
  // verilog_format: on

  localparam [NUM_QUEUES-1:0] QUEUE_ONE = {{(NUM_QUEUES - 1) {1'b0}}, 1'b1};
  localparam [`RP_LEN_W-1:0] ONE_CELL_LEN = `RP_CELL_BYTES;

  // ==========================================================================
  // Per-queue state, gathered for the shared muxes
  // ==========================================================================
  wire    [    NUM_QUEUES*QD_W-1:0] head_qd;
  wire    [         NUM_QUEUES-1:0] next_valid;
  wire    [    NUM_QUEUES*ID_W-1:0] tail_addr;
  wire    [         NUM_QUEUES-1:0] tail_copy;
  wire    [   NUM_QUEUES*CNT_W-1:0] pkt_count;
  wire    [   NUM_QUEUES*CNT_W-1:0] cell_count;
  wire    [         NUM_QUEUES-1:0] count_nonzero;
  wire    [         NUM_QUEUES-1:0] count_one;
  wire    [         NUM_QUEUES-1:0] count_multi;
  wire    [         NUM_QUEUES-1:0] pf_next_ok;
  wire    [         NUM_QUEUES-1:0] pf_arrive_ok;
  wire    [    NUM_QUEUES*QD_W-1:0] next_qd;
  wire    [         NUM_QUEUES-1:0] pf_want;
  wire    [         NUM_QUEUES-1:0] det_request;

  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker.
  wire    [         NUM_QUEUES-1:0] head_valid;
  wire    [NUM_QUEUES*QBYTES_W-1:0] byte_count;
  wire    [         NUM_QUEUES-1:0] pf_pending;
  wire    [         NUM_QUEUES-1:0] pf_discard;
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Index decode
  // ==========================================================================
  wire    [         NUM_QUEUES-1:0] app_dec = QUEUE_ONE << s_app_queue;
  wire    [         NUM_QUEUES-1:0] pick_dec = QUEUE_ONE << pick_queue;
  wire    [         NUM_QUEUES-1:0] ha_dec = QUEUE_ONE << ha_queue;

  // ==========================================================================
  // Append
  // ==========================================================================
  reg                               app_wait_reg;
  reg                               app_queue_nonzero;
  reg                               app_queue_one;
  reg                               app_queue_copy;
  reg                               app_queue_drop;
  reg                               app_queue_head;
  reg     [               ID_W-1:0] app_queue_tail;
  wire                              det_take_drop;

  integer                           a;
  always @* begin
    app_queue_nonzero = 1'b0;
    app_queue_one     = 1'b0;
    app_queue_copy    = 1'b0;
    app_queue_drop    = 1'b0;
    app_queue_head    = 1'b0;
    app_queue_tail    = {ID_W{1'b0}};
    for (a = 0; a < NUM_QUEUES; a = a + 1) begin
      app_queue_nonzero = app_queue_nonzero | (count_nonzero[a] & app_dec[a]);
      app_queue_one     = app_queue_one | (count_one[a] & app_dec[a]);
      app_queue_copy    = app_queue_copy | (tail_copy[a] & app_dec[a]);
      app_queue_drop    = app_queue_drop | (q_dropmode[a] & app_dec[a]);
      app_queue_head    = app_queue_head | (q_head_valid[a] & app_dec[a]);
      app_queue_tail    = app_queue_tail | (tail_addr[a*ID_W+:ID_W] & {ID_W{app_dec[a]}});
    end
  end

  // A link write that was presented keeps its path until accepted, even if
  // drop mode starts meanwhile, so the write handshake is never withdrawn.
  wire app_drop = app_queue_drop & ~app_wait_reg;

  // The only entry popped in this cycle needs no successor link, and the
  // appended entry becomes the head directly.
  wire tail_leaving = ~app_wait_reg & app_queue_one & app_queue_head &
      pick_valid & (pick_queue == s_app_queue);
  wire app_linked = app_queue_nonzero & ~tail_leaving;

  assign m_ltw_valid = rst_n & s_app_valid & ~app_drop & app_linked & ~app_queue_copy;
  assign m_ltw_cell  = app_queue_tail[CELL_W-1:0];
  assign m_ltw_qd    = s_app_qd;
  assign m_ctw_valid = rst_n & s_app_valid & ~app_drop & app_linked & app_queue_copy;
  assign m_ctw_copy  = app_queue_tail[COPY_W-1:0];
  assign m_ctw_qd    = s_app_qd;

  wire link_ready = app_queue_copy ? m_ctw_ready : m_ltw_ready;
  assign s_app_ready = rst_n & (app_drop ? det_take_drop : (~app_linked | link_ready));

  // A dropped append takes no link write, so its handshake is formed from
  // the flush channel alone, which keeps the link readies off the drop events.
  wire app_drop_fire = rst_n & s_app_valid & app_drop & det_take_drop;
  wire link_stall = s_app_valid & ~app_drop & app_linked & ~link_ready & rst_n;

  wire [`RP_LEN_W-1:0] app_len = s_app_qd[QD_LEN_LSB+:`RP_LEN_W];
  wire [`RP_NCELL_W-1:0] app_cells = cells_of(app_len);

  always @(posedge clk)
    if (!rst_n) app_wait_reg <= 1'b0;
    else if (link_stall | app_wait_reg) app_wait_reg <= link_stall;

  // The queue of a waiting append is kept decoded in a register, which is
  // exact because a stalled append holds its payload. This keeps the input
  // index out of the flush arbiter.
  reg [NUM_QUEUES-1:0] app_wait_dec_reg;

  always @(posedge clk)
    if (!rst_n) app_wait_dec_reg <= {NUM_QUEUES{1'b0}};
    else if (link_stall | app_wait_reg) app_wait_dec_reg <= app_dec & {NUM_QUEUES{link_stall}};

  // ==========================================================================
  // Pick and packet start
  // ==========================================================================
  wire                  pick_head_valid = |(q_head_valid & pick_dec);
  wire                  pick_multi = |(count_multi & pick_dec);
  wire                  pick_next_valid = |(next_valid & pick_dec);
  wire [NUM_QUEUES-1:0] pick_pf_live = ~pf_discard & pick_dec;
  wire [NUM_QUEUES-1:0] pf_present;
  wire [NUM_QUEUES-1:0] pf_hold_dec;
  wire                  pf_fire;
  wire                  pick_pf_safe;
  reg  [      QD_W-1:0] pick_qd;

  // A read fired in this cycle makes the queue safe as a pending one does.
  // The fire strobe comes late, after the bank check of the link port, so it
  // is ANDed in after the reduction instead of into every queue.
  assign pick_pf_safe = |(pf_pending & pick_pf_live) | (pf_fire & (|(pf_hold_dec & pick_pf_live)));

  integer p;
  always @* begin
    pick_qd = {QD_W{1'b0}};
    for (p = 0; p < NUM_QUEUES; p = p + 1) begin
      pick_qd = pick_qd | (head_qd[p*QD_W+:QD_W] & {QD_W{pick_dec[p]}});
    end
  end

  wire            pick_fire = pick_valid & pick_head_valid;

  // next QD of the picked queue
  reg  [QD_W-1:0] pick_next_qd;

  always @* begin
    pick_next_qd = {QD_W{1'b0}};
    for (p = 0; p < NUM_QUEUES; p = p + 1) begin
      pick_next_qd = pick_next_qd | (next_qd[p*QD_W+:QD_W] & {QD_W{pick_dec[p]}});
    end
  end

  wire                   pick_need_succ = pick_multi & ~pick_next_valid & ~pick_pf_safe;

  reg                    ps_valid_reg;
  reg  [       GQ_W-1:0] ps_queue_reg;
  reg  [       QD_W-1:0] ps_qd_reg;
  reg                    ps_need_succ_reg;
  reg  [`RP_NCELL_W-1:0] erp_cells_reg;

  always @(posedge clk)
    if (!rst_n) ps_valid_reg <= 1'b0;
    else if (pick_fire | ps_valid_reg) ps_valid_reg <= pick_fire;

  always @(posedge clk)
    if (pick_fire) begin
      ps_queue_reg     <= pick_queue;
      ps_qd_reg        <= pick_qd;
      ps_need_succ_reg <= pick_need_succ;
      erp_cells_reg    <= cells_of(pick_qd[QD_LEN_LSB+:`RP_LEN_W]);
    end

  assign ps_valid     = ps_valid_reg;
  assign ps_queue     = ps_queue_reg;
  assign ps_qd        = ps_qd_reg;
  assign ps_need_succ = ps_need_succ_reg;
  assign erp_valid    = ps_valid_reg;
  assign erp_queue    = ps_queue_reg;
  assign erp_cells    = erp_cells_reg;

  wire [NUM_QUEUES-1:0] ps_dec = QUEUE_ONE << ps_queue_reg;

  // ==========================================================================
  // Successor prefetch
  // ==========================================================================
  wire [NUM_QUEUES-1:0] pf_fire_dec;
  wire [NUM_QUEUES-1:0] rsp_dec;
  wire [      GQ_W-1:0] rsp_queue;
  wire [      QD_W-1:0] rsp_qd;

  // Direct reads, in the order response, head advance, pop
  wire [ `RP_LEN_W-1:0] rsp_len = rsp_qd[QD_LEN_LSB+:`RP_LEN_W];
  wire [ `RP_LEN_W-1:0] ha_len = ha_qd[QD_LEN_LSB+:`RP_LEN_W];
  wire                  rsp_short = rsp_qd[QD_COPY_BIT] | (rsp_len <= ONE_CELL_LEN);
  wire                  ha_short = ha_qd[QD_COPY_BIT] | (ha_len <= ONE_CELL_LEN);

  wire                  rsp_pf_load = rsp_short & (|(rsp_dec & ~pf_discard & pf_arrive_ok));
  wire                  ha_pf_load = ha_valid & ha_short & (|(ha_dec & ~pf_pending & pf_arrive_ok));
  wire                  pick_pf_load = pick_fire & (|(pf_next_ok & pick_dec));

  wire                  direct_load = rsp_pf_load | ha_pf_load | pick_pf_load;
  wire [      GQ_W-1:0] direct_queue = rsp_pf_load ? rsp_queue : ha_pf_load ? ha_queue : pick_queue;
  wire [NUM_QUEUES-1:0] direct_dec = rsp_pf_load ? rsp_dec : ha_pf_load ? ha_dec : pick_dec;
  wire [      QD_W-1:0] direct_qd = rsp_pf_load ? rsp_qd : ha_pf_load ? ha_qd : pick_next_qd;

  rp_qmgr_prefetch #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_prefetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .head_qd        (head_qd),
      .pf_want        (pf_want),
      .direct_load    (direct_load),
      .direct_dec     (direct_dec),
      .direct_queue   (direct_queue),
      .direct_qd      (direct_qd),
      .m_lpf_valid    (m_lpf_valid),
      .m_lpf_ready    (m_lpf_ready),
      .m_lpf_cell     (m_lpf_cell),
      .m_lpf_rsp_valid(m_lpf_rsp_valid),
      .m_lpf_rsp_data (m_lpf_rsp_data),
      .m_cpf_valid    (m_cpf_valid),
      .m_cpf_ready    (m_cpf_ready),
      .m_cpf_copy     (m_cpf_copy),
      .m_cpf_rsp_valid(m_cpf_rsp_valid),
      .m_cpf_rsp_qd   (m_cpf_rsp_qd),
      .pf_present     (pf_present),
      .pf_fire        (pf_fire),
      .pf_fire_dec    (pf_fire_dec),
      .pf_hold_dec    (pf_hold_dec),
      .rsp_dec        (rsp_dec),
      .rsp_queue      (rsp_queue),
      .rsp_qd         (rsp_qd)
  );

  // ==========================================================================
  // Flush and drop-mode appends
  // ==========================================================================
  wire [NUM_QUEUES-1:0] det_grant;

  rp_qmgr_flush #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_flush (
      .clk             (clk),
      .rst_n           (rst_n),
      .det_request     (det_request),
      .head_qd         (head_qd),
      .pkt_count       (pkt_count),
      .cell_count      (cell_count),
      .app_drop_fire   (app_drop_fire),
      .app_dec         (app_dec),
      .s_app_queue     (s_app_queue),
      .s_app_qd        (s_app_qd),
      .app_cells       (app_cells),
      .det_grant       (det_grant),
      .det_take_drop   (det_take_drop),
      .m_det_valid     (m_det_valid),
      .m_det_ready     (m_det_ready),
      .m_det_qd        (m_det_qd),
      .m_det_count     (m_det_count),
      .erf_valid       (erf_valid),
      .erf_queue       (erf_queue),
      .erf_cells       (erf_cells),
      .evt_q_flush_drop(evt_q_flush_drop)
  );

  // ==========================================================================
  // Queue state
  // ==========================================================================
  wire [NUM_QUEUES-1:0] pop_dec = ps_dec & {NUM_QUEUES{ps_valid_reg}};

  genvar q;
  generate
    for (q = 0; q < NUM_QUEUES; q = q + 1) begin : g_queue
      rp_qmgr_queue #(
          .NUM_PORTS      (NUM_PORTS),
          .QUEUES_PER_PORT(QUEUES_PER_PORT),
          .CLASS_GROUPS   (CLASS_GROUPS),
          .NUM_CELLS      (NUM_CELLS),
          .COPY_ENTRIES   (COPY_ENTRIES)
      ) u_queue (
          .clk            (clk),
          .rst_n          (rst_n),
          .s_app_valid    (s_app_valid),
          .s_app_qd       (s_app_qd),
          .s_app_tail     (s_app_tail),
          .app_select     (app_dec[q]),
          .app_wait       (app_wait_reg),
          .app_wait_here  (app_wait_dec_reg[q]),
          .app_cells      (app_cells),
          .m_ltw_ready    (m_ltw_ready),
          .m_ctw_ready    (m_ctw_ready),
          .pick_valid     (pick_valid),
          .pick_select    (pick_dec[q]),
          .pop            (pop_dec[q]),
          .pop_cells      (erp_cells_reg),
          .ha_valid       (ha_valid),
          .ha_select      (ha_dec[q]),
          .ha_qd          (ha_qd),
          .rsp_hit        (rsp_dec[q]),
          .rsp_qd         (rsp_qd),
          .pf_present     (pf_present[q]),
          .pf_fire        (pf_fire_dec[q]),
          .pf_hold        (pf_hold_dec[q]),
          .det_hit        (det_grant[q]),
          .dropmode       (q_dropmode[q]),
          .head_qd        (head_qd[q*QD_W+:QD_W]),
          .head_valid     (head_valid[q]),
          .next_valid     (next_valid[q]),
          .tail_addr      (tail_addr[q*ID_W+:ID_W]),
          .tail_copy      (tail_copy[q]),
          .pkt_count      (pkt_count[q*CNT_W+:CNT_W]),
          .byte_count     (byte_count[q*QBYTES_W+:QBYTES_W]),
          .cell_count     (cell_count[q*CNT_W+:CNT_W]),
          .count_nonzero  (count_nonzero[q]),
          .count_one      (count_one[q]),
          .count_multi    (count_multi[q]),
          .pf_want        (pf_want[q]),
          .pf_next_ok     (pf_next_ok[q]),
          .pf_arrive_ok   (pf_arrive_ok[q]),
          .next_qd        (next_qd[q*QD_W+:QD_W]),
          .pf_pending     (pf_pending[q]),
          .pf_discard     (pf_discard[q]),
          .det_request    (det_request[q]),
          .status_head    (q_head_valid[q]),
          .status_nonempty(q_nonempty[q]),
          .inflight       (q_inflight[q]),
          .head_len       (q_head_len[q*`RP_LEN_W+:`RP_LEN_W]),
          .flush_pending  (q_flush_pending[q])
      );
    end
  endgenerate

endmodule
