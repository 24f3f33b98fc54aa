// ============================================================================
// rp_qmgr_queue.v : head, next, tail and counts of one queue
// ============================================================================
`include "rp_tm_defs.vh"

module rp_qmgr_queue #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    clk,
    rst_n,
    s_app_valid,
    s_app_qd,
    s_app_tail,
    app_select,
    app_wait,
    app_wait_here,
    app_cells,
    m_ltw_ready,
    m_ctw_ready,
    pick_valid,
    pick_select,
    pop,
    pop_cells,
    ha_valid,
    ha_select,
    ha_qd,
    rsp_hit,
    rsp_qd,
    pf_present,
    pf_fire,
    pf_hold,
    det_hit,
    dropmode,
    head_qd,
    head_valid,
    next_valid,
    tail_addr,
    tail_copy,
    pkt_count,
    byte_count,
    cell_count,
    count_nonzero,
    count_one,
    count_multi,
    pf_want,
    pf_next_ok,
    pf_arrive_ok,
    next_qd,
    pf_pending,
    pf_discard,
    det_request,
    status_head,
    status_nonempty,
    inflight,
    head_len,
    flush_pending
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
  input  wire                   clk;
  input  wire                   rst_n;

  // append
  input  wire                   s_app_valid;
  input  wire [QD_W-1:0]        s_app_qd;
  input  wire [ID_W-1:0]        s_app_tail;
  input  wire                   app_select;
  input  wire                   app_wait;
  input  wire                   app_wait_here;
  input  wire [`RP_NCELL_W-1:0] app_cells;
  input  wire                   m_ltw_ready;
  input  wire                   m_ctw_ready;

  // pick, pop and head advance
  input  wire                   pick_valid;
  input  wire                   pick_select;
  input  wire                   pop;
  input  wire [`RP_NCELL_W-1:0] pop_cells;
  input  wire                   ha_valid;
  input  wire                   ha_select;
  input  wire [QD_W-1:0]        ha_qd;

  // successor prefetch
  input  wire                   rsp_hit;
  input  wire [QD_W-1:0]        rsp_qd;
  input  wire                   pf_present;
  input  wire                   pf_fire;
  input  wire                   pf_hold;

  // flush
  input  wire                   det_hit;
  input  wire                   dropmode;

  // state for the shared logic
  output wire [QD_W-1:0]        head_qd;
  output wire                   head_valid;
  output wire                   next_valid;
  output wire [ID_W-1:0]        tail_addr;
  output wire                   tail_copy;
  output wire [CNT_W-1:0]       pkt_count;
  output wire [QBYTES_W-1:0]    byte_count;
  output wire [CNT_W-1:0]       cell_count;
  output wire                   count_nonzero;
  output wire                   count_one;
  output wire                   count_multi;
  output wire                   pf_want;
  output wire                   pf_next_ok;
  output wire                   pf_arrive_ok;
  output wire [QD_W-1:0]        next_qd;
  output wire                   pf_pending;
  output wire                   pf_discard;
  output wire                   det_request;

  // status
  output wire                   status_head;
  output wire                   status_nonempty;
  output wire                   inflight;
  output wire [`RP_LEN_W-1:0]   head_len;
  output wire                   flush_pending;
  // verilog_format: on

  localparam [CNT_W-1:0] COUNT_TWO = {{(CNT_W - 2) {1'b0}}, 2'b10};
  localparam [`RP_LEN_W-1:0] ONE_CELL_LEN = `RP_CELL_BYTES;

  // ==========================================================================
  // State and events
  // ==========================================================================
  reg  [     QD_W-1:0] head_qd_reg;
  reg                  head_valid_reg;
  reg  [     QD_W-1:0] next_qd_reg;
  reg                  next_valid_reg;
  reg  [     ID_W-1:0] tail_addr_reg;
  reg                  tail_copy_reg;
  reg  [    CNT_W-1:0] pkt_count_reg;
  reg                  multi_reg;
  reg  [ QBYTES_W-1:0] byte_count_reg;
  reg  [    CNT_W-1:0] cell_count_reg;
  reg                  inflight_reg;
  reg                  pf_pending_reg;
  reg                  pf_discard_reg;
  reg                  flush_pending_reg;
  reg                  flush_done_reg;
  reg                  status_head_reg;
  reg                  status_nonempty_reg;

  wire                 pick_hit = pick_valid & pick_select & status_head_reg;
  wire                 ha_hit = ha_valid & ha_select;

  // The head's own prefetch can be relied on at a pop only once the read
  // has been taken, because the popped cell may be freed soon after.
  wire                 pf_held = pf_present & ~pf_fire;
  wire                 own_unsafe = pf_held & ~pf_discard_reg;
  wire                 rsp_use = rsp_hit & ~pf_discard_reg;

  wire                 nonzero = |pkt_count_reg;
  wire                 one = nonzero & ~multi_reg;
  wire                 two = (pkt_count_reg == COUNT_TWO);

  // The append outcome for this queue is formed again from its own state,
  // equal to the shared decision when the append names it. This keeps the
  // wide lookup behind s_app_ready out of every queue's update.
  wire                 app_leaving_if_pick = ~app_wait & one;
  wire                 app_leaving = app_leaving_if_pick & pick_hit;
  wire                 app_linked_here = nonzero & ~app_leaving;
  wire                 link_ready_here = tail_copy_reg ? m_ctw_ready : m_ltw_ready;
  wire                 app_blocked = dropmode & ~app_wait;
  wire                 app_try = rst_n & s_app_valid & app_select & ~app_blocked;

  // The append outcome is also formed for both values of the late pick
  // strobe, which selects it last.
  wire                 app_hit_pick = app_try & (~nonzero | app_leaving_if_pick | link_ready_here);
  wire                 app_hit_stay = app_try & (~nonzero | link_ready_here);
  wire                 app_hit = pick_hit ? app_hit_pick : app_hit_stay;
  wire                 stall_hit = app_try & app_linked_here & ~link_ready_here;

  wire [`RP_LEN_W-1:0] app_len = s_app_qd[QD_LEN_LSB+:`RP_LEN_W];
  wire [`RP_LEN_W-1:0] head_len_now = head_qd_reg[QD_LEN_LSB+:`RP_LEN_W];
  wire                 head_short = head_qd_reg[QD_COPY_BIT] | (head_len_now <= ONE_CELL_LEN);

  // ==========================================================================
  // Head
  // ==========================================================================
  reg  [     QD_W-1:0] head_qd_next;
  reg                  head_valid_next;
  reg                  head_en;
  reg  [     QD_W-1:0] head_pick_qd;
  reg                  head_pick_valid;
  reg  [     QD_W-1:0] head_stay_qd;
  reg                  head_stay_en;

  // The update is formed for a pick and for no pick in this cycle, and the
  // late pick strobe chooses between them last.
  always @* begin
    head_pick_qd    = head_qd_reg;
    head_pick_valid = 1'b1;
    if (rsp_use) head_pick_qd = rsp_qd;
    else if (next_valid_reg) head_pick_qd = next_qd_reg;
    else if (app_hit_pick & (~nonzero | one)) head_pick_qd = s_app_qd;
    else head_pick_valid = 1'b0;
  end

  always @* begin
    head_stay_qd = head_qd_reg;
    head_stay_en = 1'b1;
    if (ha_hit) head_stay_qd = ha_qd;
    else if (rsp_use & inflight_reg) head_stay_qd = rsp_qd;
    else if (app_hit_stay & ~nonzero) head_stay_qd = s_app_qd;
    else head_stay_en = 1'b0;
  end

  always @* begin
    head_en         = det_hit | pick_hit | head_stay_en;
    head_qd_next    = pick_hit ? head_pick_qd : head_stay_qd;
    head_valid_next = ~det_hit & (pick_hit ? head_pick_valid : head_stay_en | head_valid_reg);
  end

  always @(posedge clk)
    if (!rst_n) head_valid_reg <= 1'b0;
    else if (head_en) head_valid_reg <= head_valid_next;

  always @(posedge clk) if (head_en & ~det_hit) head_qd_reg <= head_qd_next;

  // ==========================================================================
  // Next
  // ==========================================================================
  // An append behind a lone entry fills the next QD directly. No prefetch
  // can return a next QD for that head, since reads are only issued with
  // two or more entries and no next QD.
  reg  [QD_W-1:0] next_qd_next;
  reg             next_valid_next;
  reg             next_en;
  wire            next_app_pick = app_hit_pick & two;
  wire            next_app_stay = app_hit_stay & one;
  wire            next_rsp_stay = rsp_use & ~inflight_reg;

  always @* begin
    next_en         = det_hit | pick_hit | next_app_stay | next_rsp_stay;
    next_qd_next    = (pick_hit ? next_app_pick : next_app_stay) ? s_app_qd : rsp_qd;
    next_valid_next = ~det_hit & (pick_hit ? next_app_pick : 1'b1);
  end

  always @(posedge clk)
    if (!rst_n) next_valid_reg <= 1'b0;
    else if (next_en) next_valid_reg <= next_valid_next;

  always @(posedge clk)
    if (~det_hit & (pick_hit ? next_app_pick : next_app_stay | next_rsp_stay))
      next_qd_reg <= next_qd_next;

  // ==========================================================================
  // Tail
  // ==========================================================================
  always @(posedge clk)
    if (app_hit) begin
      tail_addr_reg <= s_app_tail;
      tail_copy_reg <= s_app_qd[QD_COPY_BIT];
    end

  // ==========================================================================
  // Counts
  // ==========================================================================
  wire                count_en = det_hit | app_hit | pick_hit;

  // The cells of a popped packet are taken off in the next cycle, from
  // the packet start register, so the pick drives no adder. Readers see
  // the count with that pending pop already applied.
  wire                cell_en = det_hit | app_hit | pop;
  wire [   CNT_W-1:0] cell_pop = pop ? widen_cells(pop_cells) : {CNT_W{1'b0}};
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
      head_len_now
  ) : {QBYTES_W{1'b0}});
  assign cell_count_next = det_hit ? {CNT_W{1'b0}} : app_hit ? cell_count_added : cell_count_now;

  // Two or more packets is kept as a flag beside the count, because the
  // prefetch round robin over every queue starts from it and has no time
  // for a compare of the whole count.
  wire multi_next = ~det_hit &
      ((count_up & nonzero) | (count_down & multi_reg & ~two) | (count_same & multi_reg));

  always @(posedge clk)
    if (!rst_n) begin
      pkt_count_reg  <= {CNT_W{1'b0}};
      multi_reg      <= 1'b0;
      byte_count_reg <= {QBYTES_W{1'b0}};
    end else if (count_en) begin
      pkt_count_reg  <= pkt_count_next;
      multi_reg      <= multi_next;
      byte_count_reg <= byte_count_next;
    end

  always @(posedge clk)
    if (!rst_n) cell_count_reg <= {CNT_W{1'b0}};
    else if (cell_en) cell_count_reg <= cell_count_next;

  // ==========================================================================
  // In flight and prefetch
  // ==========================================================================
  // A popped head with entries behind it and no next QD waits for its
  // successor, from a prefetch whose read was taken, else from the walk.
  reg inflight_next;
  reg inflight_en;

  always @* begin
    inflight_en   = 1'b1;
    inflight_next = inflight_reg;
    if (det_hit) inflight_next = 1'b0;
    else if (pick_hit) inflight_next = multi_reg & ~next_valid_reg & ~rsp_use;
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
    end else if (pf_fire | rsp_hit | (pick_hit & own_unsafe)) begin
      pf_pending_reg <= pf_fire | (pf_pending_reg & ~rsp_hit);
      pf_discard_reg <= (pf_discard_reg & ~rsp_hit) | (pick_hit & own_unsafe);
    end

  assign pf_want = head_valid_reg & head_short & multi_reg & ~next_valid_reg & ~pf_pending_reg &
      ~pf_hold & ~flush_pending_reg;

  // Direct reads of a new head
  // A pop that moves the next QD up, with two or more entries left behind
  // it, or a successor that reaches a queue in flight with another entry
  // behind it, can have the new head's read loaded at once.
  wire [`RP_LEN_W-1:0] next_len = next_qd_reg[QD_LEN_LSB+:`RP_LEN_W];
  wire next_short = next_qd_reg[QD_COPY_BIT] | (next_len <= ONE_CELL_LEN);

  assign pf_next_ok = next_valid_reg & next_short & multi_reg & ~two & ~pf_pending_reg & ~pf_hold &
      ~flush_pending_reg;
  assign pf_arrive_ok = inflight_reg & multi_reg & ~next_valid_reg & ~pf_hold & ~flush_pending_reg;

  // ==========================================================================
  // Flush
  // ==========================================================================
  // A waiting link write holds off the flush, so the list it extends is
  // still attached when the write completes.
  wire flush_ready = flush_pending_reg & dropmode & ~inflight_reg & ~pf_pending_reg & ~pf_hold &
      ~app_wait_here;
  wire flush_empty = flush_ready & ~nonzero;
  wire flush_en = dropmode | flush_pending_reg | flush_done_reg;
  wire flush_done_next = dropmode & (flush_done_reg | det_hit | flush_empty);
  wire flush_pending_next = dropmode & ~flush_done_next;

  assign det_request = flush_ready & nonzero;

  always @(posedge clk)
    if (!rst_n) begin
      flush_pending_reg <= 1'b0;
      flush_done_reg    <= 1'b0;
    end else if (flush_en) begin
      flush_pending_reg <= flush_pending_next;
      flush_done_reg    <= flush_done_next;
    end

  // ==========================================================================
  // Status
  // ==========================================================================
  // While an append waits for its link write, the entry it links to must
  // not be picked, or the write could land after that cell is freed.
  wire nonempty_next = ~det_hit & (count_up | (count_down & multi_reg) | (count_same & nonzero));
  wire single_next = ~det_hit & ((count_up & ~nonzero) | (count_down & two) | (count_same & one));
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

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign head_qd         = head_qd_reg;
  assign head_valid      = head_valid_reg;
  assign next_valid      = next_valid_reg;
  assign next_qd         = next_qd_reg;
  assign tail_addr       = tail_addr_reg;
  assign tail_copy       = tail_copy_reg;
  assign pkt_count       = pkt_count_reg;
  assign byte_count      = byte_count_reg;
  assign cell_count      = cell_count_now;
  assign count_nonzero   = nonzero;
  assign count_one       = one;
  assign count_multi     = multi_reg;
  assign pf_pending      = pf_pending_reg;
  assign pf_discard      = pf_discard_reg;
  assign status_head     = status_head_reg;
  assign status_nonempty = status_nonempty_reg;
  assign inflight        = inflight_reg;
  assign head_len        = head_len_now;
  assign flush_pending   = flush_pending_reg;

endmodule
