// ============================================================================
// rp_qmgr.v : per-queue linked lists, append, pick and flush
// ============================================================================
`include "rp_tm_defs.vh"

// verilator lint_off UNUSEDPARAM
// The shared parameter set and its derived widths are only partly used here.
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

  `include "rp_tm_params.vh"
  // verilator lint_on UNUSEDPARAM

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

  // ==========================================================================
  // Constants and helpers
  // ==========================================================================
  // verilog_format: off
  localparam [NUM_QUEUES-1:0] QUEUE_ONE    = {{(NUM_QUEUES - 1) {1'b0}}, 1'b1};
  localparam [CNT_W-1:0]      COUNT_ONE    = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [CNT_W-1:0]      COUNT_TWO    = {{(CNT_W - 2) {1'b0}}, 2'b10};
  localparam [`RP_LEN_W-1:0]  ONE_CELL_LEN = `RP_CELL_BYTES;
  localparam                  RSP_LAT      = `RP_LINK_RD_LAT;
  // verilog_format: on

  // cells of a packet, ceil(len / 256)
  function [`RP_NCELL_W-1:0] cells_of;
    input [`RP_LEN_W-1:0] len;
    begin
      cells_of = len[`RP_LEN_W-1:`RP_CELL_SHIFT] +
          {{(`RP_NCELL_W - 1) {1'b0}}, |len[`RP_CELL_SHIFT-1:0]};
    end
  endfunction

  // bit i is the OR of bits below i, built as a log-depth prefix
  function [NUM_QUEUES-1:0] or_below;
    input [NUM_QUEUES-1:0] bits;
    integer span;
    begin
      or_below = bits << 1;
      for (span = 1; span < NUM_QUEUES; span = span * 2) begin
        or_below = or_below | (or_below << span);
      end
    end
  endfunction

  function [CNT_W-1:0] widen_cells;
    input [`RP_NCELL_W-1:0] cells;
    begin
      widen_cells = {CNT_W{1'b0}};
      widen_cells[`RP_NCELL_W-1:0] = cells;
    end
  endfunction

  function [QBYTES_W-1:0] widen_len;
    input [`RP_LEN_W-1:0] len;
    begin
      widen_len = {QBYTES_W{1'b0}};
      widen_len[`RP_LEN_W-1:0] = len;
    end
  endfunction

  // count plus one (up) or minus one
  function [CNT_W-1:0] count_step;
    input [CNT_W-1:0] count;
    input up;
    integer i;
    reg carry;
    begin
      carry = 1'b1;
      for (i = 0; i < CNT_W; i = i + 1) begin
        count_step[i] = count[i] ^ carry;
        carry = carry & (count[i] ~^ up);
      end
    end
  endfunction

  // sum of two counts
  function [CNT_W-1:0] count_sum;
    input [CNT_W-1:0] left;
    input [CNT_W-1:0] right;
    integer i;
    reg carry;
    begin
      carry = 1'b0;
      for (i = 0; i < CNT_W; i = i + 1) begin
        count_sum[i] = left[i] ^ right[i] ^ carry;
        carry        = (left[i] & right[i]) | (carry & (left[i] ^ right[i]));
      end
    end
  endfunction

  function [NUM_QUEUES-1:0] first_set;
    input [NUM_QUEUES-1:0] bits;
    begin
      first_set = bits & ~or_below(bits);
    end
  endfunction

  function [GQ_W-1:0] encode;
    input [NUM_QUEUES-1:0] onehot;
    integer i;
    begin
      encode = {GQ_W{1'b0}};
      for (i = 0; i < NUM_QUEUES; i = i + 1) begin
        if (onehot[i]) encode = encode | i[GQ_W-1:0];
      end
    end
  endfunction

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
  wire    [         NUM_QUEUES-1:0] pf_safe;
  wire    [         NUM_QUEUES-1:0] pf_present;
  wire    [         NUM_QUEUES-1:0] pf_fire_dec;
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

  wire app_fire = s_app_valid & s_app_ready;
  wire app_drop_fire = app_fire & app_drop;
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
  wire               pick_head_valid = |(q_head_valid & pick_dec);
  wire               pick_multi = |(count_multi & pick_dec);
  wire               pick_next_valid = |(next_valid & pick_dec);
  wire               pick_pf_safe = |(pf_safe & pick_dec);
  reg     [QD_W-1:0] pick_qd;

  integer            p;
  always @* begin
    pick_qd = {QD_W{1'b0}};
    for (p = 0; p < NUM_QUEUES; p = p + 1) begin
      pick_qd = pick_qd | (head_qd[p*QD_W+:QD_W] & {QD_W{pick_dec[p]}});
    end
  end

  wire                   pick_fire = pick_valid & pick_head_valid;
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

  wire    [NUM_QUEUES-1:0] ps_dec = QUEUE_ONE << ps_queue_reg;

  // ==========================================================================
  // Successor prefetch
  // ==========================================================================
  // A request goes out straight from the arbiter. One that is not taken at
  // once is parked in the hold register and presented from there until it
  // is, so the arbiter may move on meanwhile without changing the payload.
  reg                      pf_hold_valid_reg;
  reg     [      GQ_W-1:0] pf_hold_queue_reg;
  reg     [      ID_W-1:0] pf_hold_addr_reg;
  reg                      pf_hold_copy_reg;
  reg     [NUM_QUEUES-1:0] pf_mask_reg;

  wire                     pf_any = |pf_want;
  wire                     pf_commit = ~pf_hold_valid_reg & pf_any;

  // round robin over the queues that want a read
  // Both candidates are looked up and the pointer choice comes last, which
  // keeps the wide OR of the masked requests off the address path.
  wire    [NUM_QUEUES-1:0] pf_masked = pf_want & pf_mask_reg;
  wire                     pf_use_masked = |pf_masked;
  wire    [NUM_QUEUES-1:0] pf_first_masked = first_set(pf_masked);
  wire    [NUM_QUEUES-1:0] pf_first_any = first_set(pf_want);
  wire    [NUM_QUEUES-1:0] pf_pick = pf_use_masked ? pf_first_masked : pf_first_any;

  reg     [      ID_W-1:0] pf_masked_addr;
  reg     [      ID_W-1:0] pf_any_addr;
  reg                      pf_masked_copy;
  reg                      pf_any_copy;

  integer                  f;
  always @* begin
    pf_masked_addr = {ID_W{1'b0}};
    pf_any_addr    = {ID_W{1'b0}};
    pf_masked_copy = 1'b0;
    pf_any_copy    = 1'b0;
    for (f = 0; f < NUM_QUEUES; f = f + 1) begin
      pf_masked_addr = pf_masked_addr |
          (head_qd[f*QD_W+QD_ID_LSB+:ID_W] & {ID_W{pf_first_masked[f]}});
      pf_any_addr = pf_any_addr | (head_qd[f*QD_W+QD_ID_LSB+:ID_W] & {ID_W{pf_first_any[f]}});
      pf_masked_copy = pf_masked_copy | (head_qd[f*QD_W+QD_COPY_BIT] & pf_first_masked[f]);
      pf_any_copy = pf_any_copy | (head_qd[f*QD_W+QD_COPY_BIT] & pf_first_any[f]);
    end
  end

  wire [ID_W-1:0] pf_pick_addr = pf_use_masked ? pf_masked_addr : pf_any_addr;
  wire            pf_pick_copy = pf_use_masked ? pf_masked_copy : pf_any_copy;

  wire            pf_out_valid = pf_hold_valid_reg | pf_any;
  wire [GQ_W-1:0] pf_out_queue = pf_hold_valid_reg ? pf_hold_queue_reg : encode(pf_pick);
  wire [ID_W-1:0] pf_out_addr = pf_hold_valid_reg ? pf_hold_addr_reg : pf_pick_addr;
  wire            pf_out_copy = pf_hold_valid_reg ? pf_hold_copy_reg : pf_pick_copy;

  assign m_lpf_valid = rst_n & pf_out_valid & ~pf_out_copy;
  assign m_lpf_cell  = pf_out_addr[CELL_W-1:0];
  assign m_cpf_valid = rst_n & pf_out_valid & pf_out_copy;
  assign m_cpf_copy  = pf_out_addr[COPY_W-1:0];

  wire pf_fire = (m_lpf_valid & m_lpf_ready) | (m_cpf_valid & m_cpf_ready);

  wire [NUM_QUEUES-1:0] pf_hold_dec = (QUEUE_ONE << pf_hold_queue_reg) &
      {NUM_QUEUES{pf_hold_valid_reg}};
  assign pf_present  = pf_hold_dec | (pf_pick & {NUM_QUEUES{pf_commit}});
  assign pf_fire_dec = pf_present & {NUM_QUEUES{pf_fire}};

  always @(posedge clk)
    if (!rst_n) pf_hold_valid_reg <= 1'b0;
    else if (pf_out_valid) pf_hold_valid_reg <= ~pf_fire;

  always @(posedge clk)
    if (pf_commit & ~pf_fire) begin
      pf_hold_queue_reg <= encode(pf_pick);
      pf_hold_addr_reg  <= pf_pick_addr;
      pf_hold_copy_reg  <= pf_pick_copy;
    end

  always @(posedge clk)
    if (!rst_n) pf_mask_reg <= {NUM_QUEUES{1'b0}};
    else if (pf_commit) pf_mask_reg <= or_below(pf_pick);

  // Responses return in order a fixed time after the request handshake, so a
  // shift register of queue tags names the queue of each response.
  reg [     RSP_LAT-1:0] rsp_tag_valid_reg;
  reg [RSP_LAT*GQ_W-1:0] rsp_tag_queue_reg;
  reg [     RSP_LAT-1:0] rsp_tag_copy_reg;

  always @(posedge clk)
    if (!rst_n) rsp_tag_valid_reg <= {RSP_LAT{1'b0}};
    else if (pf_fire | (|rsp_tag_valid_reg))
      rsp_tag_valid_reg <= {rsp_tag_valid_reg[RSP_LAT-2:0], pf_fire};

  always @(posedge clk)
    if (pf_fire | (|rsp_tag_valid_reg)) begin
      rsp_tag_queue_reg <= {rsp_tag_queue_reg[(RSP_LAT-1)*GQ_W-1:0], pf_out_queue};
      rsp_tag_copy_reg  <= {rsp_tag_copy_reg[RSP_LAT-2:0], pf_out_copy};
    end

  wire rsp_copy = rsp_tag_copy_reg[RSP_LAT-1];
  wire rsp_valid = rsp_tag_valid_reg[RSP_LAT-1] & (rsp_copy ? m_cpf_rsp_valid : m_lpf_rsp_valid);
  wire [GQ_W-1:0] rsp_queue = rsp_tag_queue_reg[(RSP_LAT-1)*GQ_W+:GQ_W];
  wire [QD_W-1:0] rsp_qd = rsp_copy ? m_cpf_rsp_qd : m_lpf_rsp_data;
  wire [NUM_QUEUES-1:0] rsp_dec = (QUEUE_ONE << rsp_queue) & {NUM_QUEUES{rsp_valid}};

  // ==========================================================================
  // Flush and drop-mode appends
  // ==========================================================================
  reg det_valid_reg;
  reg [QD_W-1:0] det_qd_reg;
  reg [CNT_W-1:0] det_count_reg;
  reg erf_valid_reg;
  reg [GQ_W-1:0] erf_queue_reg;
  reg [CNT_W-1:0] erf_cells_reg;
  reg [NUM_QUEUES-1:0] evt_flush_drop_reg;

  reg [GQ_W-1:0] drop_queue_reg;
  reg [CNT_W-1:0] drop_left_reg;

  // A flush waits until the drops of the previous one have been counted
  wire drop_busy = |drop_left_reg;
  wire det_free = ~det_valid_reg | m_det_ready;
  wire det_any = |det_request;
  wire det_load_flush = det_free & det_any & ~drop_busy;
  wire det_load = det_load_flush | app_drop_fire;
  wire [NUM_QUEUES-1:0] det_pick = first_set(det_request);
  wire [NUM_QUEUES-1:0] det_grant = det_pick & {NUM_QUEUES{det_load_flush}};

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

  // drop events of flushed entries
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

  assign m_det_valid      = det_valid_reg;
  assign m_det_qd         = det_qd_reg;
  assign m_det_count      = det_count_reg;
  assign erf_valid        = erf_valid_reg;
  assign erf_queue        = erf_queue_reg;
  assign erf_cells        = erf_cells_reg;
  assign evt_q_flush_drop = evt_flush_drop_reg;

  // ==========================================================================
  // Queue state
  // ==========================================================================
  genvar q;
  generate
    for (q = 0; q < NUM_QUEUES; q = q + 1) begin : g_queue
      reg  [     QD_W-1:0] head_qd_reg;
      reg                  head_valid_reg;
      reg  [     QD_W-1:0] next_qd_reg;
      reg                  next_valid_reg;
      reg  [     ID_W-1:0] tail_addr_reg;
      reg                  tail_copy_reg;
      reg  [    CNT_W-1:0] pkt_count_reg;
      reg  [ QBYTES_W-1:0] byte_count_reg;
      reg  [    CNT_W-1:0] cell_count_reg;
      reg                  inflight_reg;
      reg                  pf_pending_reg;
      reg                  pf_discard_reg;
      reg                  flush_pending_reg;
      reg                  flush_done_reg;
      reg                  status_head_reg;
      reg                  status_nonempty_reg;

      // events on this queue
      wire                 pick_hit = pick_valid & pick_dec[q] & status_head_reg;
      wire                 ha_hit = ha_valid & ha_dec[q];
      wire                 rsp_hit = rsp_dec[q];
      wire                 det_hit = det_grant[q];

      // The head's own prefetch can be relied on at a pop only once the read
      // has been taken, because the popped cell may be freed soon after.
      wire                 pf_held = pf_present[q] & ~pf_fire_dec[q];
      wire                 own_safe = (pf_pending_reg | pf_fire_dec[q]) & ~pf_discard_reg;
      wire                 own_unsafe = pf_held & ~pf_discard_reg;
      wire                 rsp_use = rsp_hit & ~pf_discard_reg;

      wire                 nonzero = |pkt_count_reg;
      wire                 multi = |pkt_count_reg[CNT_W-1:1];
      wire                 one = nonzero & ~multi;
      wire                 two = (pkt_count_reg == COUNT_TWO);

      // entries ahead of an append in this cycle, after the pick
      wire                 rest_none = ~nonzero | (one & pick_hit);
      wire                 rest_one = (one & ~pick_hit) | (two & pick_hit);

      // The append outcome for this queue is formed again from its own state,
      // equal to the shared decision when the append names it. This keeps the
      // wide lookup behind s_app_ready out of every queue's update.
      wire                 app_leaving = ~app_wait_reg & one & pick_hit;
      wire                 app_linked_here = nonzero & ~app_leaving;
      wire                 link_ready_here = tail_copy_reg ? m_ctw_ready : m_ltw_ready;
      wire                 app_blocked = q_dropmode[q] & ~app_wait_reg;
      wire                 app_try = rst_n & s_app_valid & app_dec[q] & ~app_blocked;
      wire                 app_hit = app_try & (~app_linked_here | link_ready_here);
      wire                 stall_hit = app_try & app_linked_here & ~link_ready_here;

      wire [`RP_LEN_W-1:0] head_len = head_qd_reg[QD_LEN_LSB+:`RP_LEN_W];
      wire                 head_short = head_qd_reg[QD_COPY_BIT] | (head_len <= ONE_CELL_LEN);

      // head
      reg  [     QD_W-1:0] head_qd_next;
      reg                  head_valid_next;
      reg                  head_en;

      always @* begin
        head_en         = 1'b1;
        head_qd_next    = head_qd_reg;
        head_valid_next = head_valid_reg;
        if (det_hit) begin
          head_valid_next = 1'b0;
        end else if (pick_hit) begin
          if (rsp_use) begin
            head_qd_next    = rsp_qd;
            head_valid_next = 1'b1;
          end else if (next_valid_reg) begin
            head_qd_next    = next_qd_reg;
            head_valid_next = 1'b1;
          end else if (app_hit & rest_none) begin
            head_qd_next    = s_app_qd;
            head_valid_next = 1'b1;
          end else begin
            head_valid_next = 1'b0;
          end
        end else if (ha_hit) begin
          head_qd_next    = ha_qd;
          head_valid_next = 1'b1;
        end else if (rsp_use & inflight_reg) begin
          head_qd_next    = rsp_qd;
          head_valid_next = 1'b1;
        end else if (app_hit & rest_none) begin
          head_qd_next    = s_app_qd;
          head_valid_next = 1'b1;
        end else begin
          head_en = 1'b0;
        end
      end

      always @(posedge clk)
        if (!rst_n) head_valid_reg <= 1'b0;
        else if (head_en) head_valid_reg <= head_valid_next;

      always @(posedge clk) if (head_en) head_qd_reg <= head_qd_next;

      // next
      // An append behind a lone entry fills the next QD directly. No prefetch
      // can return a next QD for that head, since reads are only issued with
      // two or more entries and no next QD.
      reg [QD_W-1:0] next_qd_next;
      reg            next_valid_next;
      reg            next_en;

      always @* begin
        next_en         = 1'b1;
        next_qd_next    = next_qd_reg;
        next_valid_next = next_valid_reg;
        if (det_hit) begin
          next_valid_next = 1'b0;
        end else if (app_hit & rest_one) begin
          next_qd_next    = s_app_qd;
          next_valid_next = 1'b1;
        end else if (pick_hit) begin
          next_valid_next = 1'b0;
        end else if (rsp_use & ~inflight_reg) begin
          next_qd_next    = rsp_qd;
          next_valid_next = 1'b1;
        end else begin
          next_en = 1'b0;
        end
      end

      always @(posedge clk)
        if (!rst_n) next_valid_reg <= 1'b0;
        else if (next_en) next_valid_reg <= next_valid_next;

      always @(posedge clk) if (next_en) next_qd_reg <= next_qd_next;

      // tail
      always @(posedge clk)
        if (app_hit) begin
          tail_addr_reg <= s_app_tail;
          tail_copy_reg <= s_app_qd[QD_COPY_BIT];
        end

      // counts
      wire                count_en = det_hit | app_hit | pick_hit;

      // The cells of a popped packet are taken off in the next cycle, from
      // the packet start register, so the pick drives no adder. Readers see
      // the count with that pending pop already applied.
      wire                pop_here = ps_valid_reg & ps_dec[q];
      wire                cell_en = det_hit | app_hit | pop_here;
      wire [   CNT_W-1:0] cell_pop = pop_here ? widen_cells(erp_cells_reg) : {CNT_W{1'b0}};
      wire [   CNT_W-1:0] cell_count_now = cell_count_reg - cell_pop;
      wire [   CNT_W-1:0] pkt_count_next;
      wire [QBYTES_W-1:0] byte_count_next;
      wire [   CNT_W-1:0] cell_count_next;

      // The count sums are formed ahead of the late append and pick strobes,
      // which only select among them. They are written as bit logic so that
      // synthesis does not fold them into one adder with the strobes on its
      // operand.
      wire                count_up = app_hit & ~pick_hit;
      wire                count_down = pick_hit & ~app_hit;
      wire                count_same = ~count_up & ~count_down;
      wire [   CNT_W-1:0] pkt_count_inc = count_step(pkt_count_reg, 1'b1);
      wire [   CNT_W-1:0] pkt_count_dec = count_step(pkt_count_reg, 1'b0);
      wire [   CNT_W-1:0] cell_count_added = count_sum(cell_count_now, widen_cells(app_cells));

      assign pkt_count_next = det_hit ? {CNT_W{1'b0}} :
          count_up ? pkt_count_inc : count_down ? pkt_count_dec : pkt_count_reg;
      assign byte_count_next = det_hit ? {QBYTES_W{1'b0}} : byte_count_reg + (app_hit ? widen_len(
          app_len
      ) : {QBYTES_W{1'b0}}) - (pick_hit ? widen_len(
          head_len
      ) : {QBYTES_W{1'b0}});
      assign cell_count_next = det_hit ? {CNT_W{1'b0}} :
          app_hit ? cell_count_added : cell_count_now;

      always @(posedge clk)
        if (!rst_n) begin
          pkt_count_reg  <= {CNT_W{1'b0}};
          byte_count_reg <= {QBYTES_W{1'b0}};
        end else if (count_en) begin
          pkt_count_reg  <= pkt_count_next;
          byte_count_reg <= byte_count_next;
        end

      always @(posedge clk)
        if (!rst_n) cell_count_reg <= {CNT_W{1'b0}};
        else if (cell_en) cell_count_reg <= cell_count_next;

      // in flight and prefetch
      // A popped head with entries behind it and no next QD waits for its
      // successor, from a prefetch whose read was taken, else from the walk.
      reg inflight_next;
      reg inflight_en;

      always @* begin
        inflight_en   = 1'b1;
        inflight_next = inflight_reg;
        if (det_hit) inflight_next = 1'b0;
        else if (pick_hit) inflight_next = multi & ~next_valid_reg & ~rsp_use;
        else if (ha_hit | (rsp_use & inflight_reg)) inflight_next = 1'b0;
        else inflight_en = 1'b0;
      end

      always @(posedge clk)
        if (!rst_n) inflight_reg <= 1'b0;
        else if (inflight_en) inflight_reg <= inflight_next;

      // A pop that finds its prefetch not yet taken hands the successor to
      // the walk instead, and the late response is dropped.
      always @(posedge clk)
        if (!rst_n) begin
          pf_pending_reg <= 1'b0;
          pf_discard_reg <= 1'b0;
        end else if (pf_fire_dec[q] | rsp_hit | (pick_hit & own_unsafe)) begin
          pf_pending_reg <= pf_fire_dec[q] | (pf_pending_reg & ~rsp_hit);
          pf_discard_reg <= (pf_discard_reg & ~rsp_hit) | (pick_hit & own_unsafe);
        end

      assign pf_want[q] = head_valid_reg & head_short & multi & ~next_valid_reg &
          ~pf_pending_reg & ~pf_hold_dec[q] & ~flush_pending_reg;
      assign pf_safe[q] = own_safe;

      // flush
      // A waiting link write holds off the flush, so the list it extends is
      // still attached when the write completes.
      wire flush_ready = flush_pending_reg & q_dropmode[q] & ~inflight_reg & ~pf_pending_reg &
          ~pf_hold_dec[q] &
          ~app_wait_dec_reg[q];
      wire flush_empty = flush_ready & ~nonzero;
      wire flush_en = q_dropmode[q] | flush_pending_reg | flush_done_reg;
      wire flush_done_next = q_dropmode[q] & (flush_done_reg | det_hit | flush_empty);
      wire flush_pending_next = q_dropmode[q] & ~flush_done_next;

      assign det_request[q] = flush_ready & nonzero;

      always @(posedge clk)
        if (!rst_n) begin
          flush_pending_reg <= 1'b0;
          flush_done_reg    <= 1'b0;
        end else if (flush_en) begin
          flush_pending_reg <= flush_pending_next;
          flush_done_reg    <= flush_done_next;
        end

      // status
      // While an append waits for its link write, the entry it links to must
      // not be picked, or the write could land after that cell is freed.
      wire nonempty_next = ~det_hit & (count_up | (count_down & multi) | (count_same & nonzero));
      wire single_next = ~det_hit &
          ((count_up & ~nonzero) | (count_down & two) | (count_same & one));
      wire hold_for_link = stall_hit & single_next;
      wire status_en = head_en | count_en | flush_en | stall_hit;

      always @(posedge clk)
        if (!rst_n) begin
          status_head_reg     <= 1'b0;
          status_nonempty_reg <= 1'b0;
        end else if (status_en) begin
          status_head_reg     <= head_valid_next & ~flush_pending_next & ~hold_for_link;
          status_nonempty_reg <= nonempty_next;
        end

      // gathered for the shared logic
      assign head_qd[q*QD_W+:QD_W]              = head_qd_reg;
      assign head_valid[q]                      = head_valid_reg;
      assign next_valid[q]                      = next_valid_reg;
      assign tail_addr[q*ID_W+:ID_W]            = tail_addr_reg;
      assign tail_copy[q]                       = tail_copy_reg;
      assign pkt_count[q*CNT_W+:CNT_W]          = pkt_count_reg;
      assign byte_count[q*QBYTES_W+:QBYTES_W]   = byte_count_reg;
      assign cell_count[q*CNT_W+:CNT_W]         = cell_count_now;
      assign count_nonzero[q]                   = nonzero;
      assign count_one[q]                       = one;
      assign count_multi[q]                     = multi;
      assign pf_pending[q]                      = pf_pending_reg;
      assign pf_discard[q]                      = pf_discard_reg;
      assign q_head_valid[q]                    = status_head_reg;
      assign q_nonempty[q]                      = status_nonempty_reg;
      assign q_inflight[q]                      = inflight_reg;
      assign q_head_len[q*`RP_LEN_W+:`RP_LEN_W] = head_len;
      assign q_flush_pending[q]                 = flush_pending_reg;
    end
  endgenerate

endmodule
