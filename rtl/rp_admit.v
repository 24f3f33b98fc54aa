// ============================================================================
// rp_admit.v : admission decisions and buffer accounting
// ============================================================================
`include "rp_tm_defs.vh"

module rp_admit #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    input wire clk,
    input wire rst_n,

    // enqueue requests
    input  wire                              s_enq_valid,
    output wire                              s_enq_ready,
    input  wire [             `RP_LEN_W-1:0] s_enq_length,
    input  wire [     $clog2(NUM_PORTS)-1:0] s_enq_port,
    input  wire [            `RP_PRIO_W-1:0] s_enq_prio,
    // verilator lint_off UNUSEDSIGNAL
    // Destination bits at and above NUM_PORTS are ignored.
    input  wire [(1<<$clog2(NUM_PORTS))-1:0] s_enq_dest,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [        `RP_QUEUE_IN_W-1:0] s_enq_queue,

    // decisions
    output wire                               m_dec_valid,
    input  wire                               m_dec_ready,
    output wire                               m_dec_drop,
    output wire [            `RP_NCELL_W-1:0] m_dec_ncells,
    output wire [              `RP_LEN_W-1:0] m_dec_len,
    output wire [      $clog2(NUM_PORTS)-1:0] m_dec_port,
    output wire [               `RP_PG_W-1:0] m_dec_pg,
    output wire [              NUM_PORTS-1:0] m_dec_dest,
    output wire [              NUM_PORTS-1:0] m_dec_mark,
    output wire [$clog2(QUEUES_PER_PORT)-1:0] m_dec_queue,

    // releases
    input wire                                         ird_valid,
    input wire [                $clog2(NUM_PORTS)-1:0] ird_port,
    input wire [                         `RP_PG_W-1:0] ird_pg,
    input wire [                      `RP_NCELL_W-1:0] ird_cells,
    input wire                                         irw_valid,
    input wire [                $clog2(NUM_PORTS)-1:0] irw_port,
    input wire [                         `RP_PG_W-1:0] irw_pg,
    input wire [                      `RP_NCELL_W-1:0] irw_cells,
    input wire                                         erp_valid,
    input wire [$clog2(NUM_PORTS*QUEUES_PER_PORT)-1:0] erp_queue,
    input wire [                      `RP_NCELL_W-1:0] erp_cells,
    input wire                                         erf_valid,
    input wire [$clog2(NUM_PORTS*QUEUES_PER_PORT)-1:0] erf_queue,
    input wire [                  $clog2(NUM_CELLS):0] erf_cells,
    input wire [                                  1:0] cprel_count,

    // flow control
    input  wire [NUM_PORTS*QUEUES_PER_PORT-1:0] q_dropmode,
    output wire [   NUM_PORTS*`RP_NUM_PRIO-1:0] xoff_level,

    // configuration
    input wire [                                   `RP_NUM_PRIO-1:0] cfg_lossless_mask,
    input wire [                     QUEUES_PER_PORT*`RP_PRIO_W-1:0] cfg_prio_map,
    input wire [                                $clog2(NUM_CELLS):0] cfg_shared_size,
    input wire [         `RP_NUM_PROFILES*($clog2(NUM_CELLS)+1)-1:0] cfg_prof_min,
    input wire [         `RP_NUM_PROFILES*($clog2(NUM_CELLS)+1)-1:0] cfg_prof_hdrm,
    input wire [         `RP_NUM_PROFILES*($clog2(NUM_CELLS)+1)-1:0] cfg_prof_xoff,
    input wire [         `RP_NUM_PROFILES*($clog2(NUM_CELLS)+1)-1:0] cfg_prof_xon,
    input wire [              NUM_PORTS*`RP_NUM_PRIO*`RP_PROF_W-1:0] cfg_pg_prof,
    input wire [          NUM_PORTS*QUEUES_PER_PORT*`RP_ALPHA_W-1:0] cfg_q_alpha,
    input wire [NUM_PORTS*QUEUES_PER_PORT*($clog2(NUM_CELLS)+1)-1:0] cfg_q_mark,
    input wire [                             $clog2(COPY_ENTRIES):0] cfg_copy_reserve,
    input wire [                             $clog2(COPY_ENTRIES):0] cfg_copy_xoff,
    input wire [                             $clog2(COPY_ENTRIES):0] cfg_copy_xon,

    // events and status
    output wire [NUM_PORTS*QUEUES_PER_PORT-1:0] evt_q_drop,
    output wire [NUM_PORTS*QUEUES_PER_PORT-1:0] evt_q_mark,
    output wire                                 evt_malformed,
    output wire                                 evt_lossless_drop,
    output wire                                 evt_copy_drop,
    output wire [          $clog2(NUM_CELLS):0] stat_shared_used
);

  // verilator lint_off UNUSEDPARAM
  // The shared width header defines more than this module uses.
  `include "rp_tm_params.vh"
  // verilator lint_on UNUSEDPARAM

  // ==========================================================================
  // Local widths
  // ==========================================================================
  localparam NCELL_W = `RP_NCELL_W;
  localparam LEN_W = `RP_LEN_W;
  localparam PRIO_W = `RP_PRIO_W;
  localparam ALPHA_W = `RP_ALPHA_W;
  localparam PROF_W = `RP_PROF_W;
  localparam CMP_W = CNT_W + 3;
  localparam THR_W = CNT_W + 10;

  // An alpha field a stands for 2^(a - 4), so the queue side of the threshold
  // compare is scaled by 2^4 and the pool side shifted left by a.
  localparam QSHIFT = 4;
  localparam ALPHA_VALUES = 1 << ALPHA_W;

  localparam [LEN_W-1:0] MAX_LEN = `RP_MAX_LEN;

  integer g;
  genvar gp, gq, gv, gs;

  // ==========================================================================
  // Pipeline control
  // ==========================================================================
  // Every stage moves together, so a stall holds the whole pipeline and the
  // decision stage is evaluated again in each stalled cycle.
  reg  out_valid_reg;
  wire advance = ~out_valid_reg | m_dec_ready;

  assign s_enq_ready = advance;

  // ==========================================================================
  // Counts from the counter blocks
  // ==========================================================================
  wire [          CNT_W-1:0] cur_min_used;
  wire [          CNT_W-1:0] cur_shared_used;
  wire [          CNT_W-1:0] cur_hdrm_used;
  wire [          CNT_W-1:0] cur_total;
  wire [   NUM_PG*CNT_W-1:0] shared_used;
  wire [   NUM_PG*CNT_W-1:0] hdrm_used;
  wire [NUM_PORTS*CNT_W-1:0] dest_qused;
  wire [         NUM_PG-1:0] buf_xoff;
  wire                       commit_copy_fail;
  wire                       commit_copy_xoff;
  wire                       copy_xon;

  // ==========================================================================
  // Request capture
  // ==========================================================================
  reg                        enq_valid_reg;
  reg  [          LEN_W-1:0] enq_length_reg;
  reg  [         PORT_W-1:0] enq_port_reg;
  reg  [         PRIO_W-1:0] enq_prio_reg;
  reg  [      NUM_PORTS-1:0] enq_dest_reg;
  reg  [ `RP_QUEUE_IN_W-1:0] enq_queue_reg;

  reg                        req_valid_reg;
  reg  [          LEN_W-1:0] req_length_reg;
  reg  [         PROF_W-1:0] req_prof_reg;
  reg  [         PORT_W-1:0] req_port_reg;
  reg  [         PRIO_W-1:0] req_prio_reg;
  reg  [      NUM_PORTS-1:0] req_dest_reg;
  reg  [ `RP_QUEUE_IN_W-1:0] req_queue_reg;
  reg  [     NUM_QUEUES-1:0] req_qsel_reg;

  always @(posedge clk)
    if (!rst_n) enq_valid_reg <= 1'b0;
    else if (advance) enq_valid_reg <= s_enq_valid;

  always @(posedge clk)
    if (advance & s_enq_valid) begin
      enq_length_reg <= s_enq_length;
      enq_port_reg   <= s_enq_port;
      enq_prio_reg   <= s_enq_prio;
      enq_dest_reg   <= s_enq_dest[NUM_PORTS-1:0];
      enq_queue_reg  <= s_enq_queue;
    end

  // Profile lookup
  // The profile vector is padded to a power of two, so that every group
  // index selects a defined entry.
  reg [(1<<PGI_W)*PROF_W-1:0] pg_prof_padded;

  always @* begin
    pg_prof_padded                                    = {((1 << PGI_W) * PROF_W) {1'b0}};
    pg_prof_padded[NUM_PORTS*`RP_NUM_PRIO*PROF_W-1:0] = cfg_pg_prof;
  end

  // The profile index is registered a stage ahead of the limits it selects,
  // because the group mux and the limit arithmetic do not fit one cycle.
  wire enq_port_bad = ({1'b0, enq_port_reg} >= NUM_PORTS[PORT_W:0]);
  wire [PGI_W-1:0] enq_grp = enq_port_bad ? {PGI_W{1'b0}} : {enq_port_reg, enq_prio_reg};
  wire [PROF_W-1:0] enq_prof = pg_prof_padded[enq_grp*PROF_W+:PROF_W];

  // Queue select
  // Each destination port gets its own copy of the one-hot queue select, which
  // keeps the alpha, mark and drop-mode selects of the next stage off a
  // shared high-fanout decode.
  wire enq_queue_bad = ({1'b0, enq_queue_reg} >= QUEUES_PER_PORT[`RP_QUEUE_IN_W:0]);
  wire [QID_W-1:0] enq_qidx = enq_queue_bad ? {QID_W{1'b0}} : enq_queue_reg[QID_W-1:0];
  wire [QUEUES_PER_PORT-1:0] enq_qsel;

  generate
    for (gs = 0; gs < QUEUES_PER_PORT; gs = gs + 1) begin : g_enq_qsel
      assign enq_qsel[gs] = (enq_qidx == gs);
    end
  endgenerate

  always @(posedge clk)
    if (!rst_n) req_valid_reg <= 1'b0;
    else if (advance) req_valid_reg <= enq_valid_reg;

  always @(posedge clk)
    if (advance & enq_valid_reg) begin
      req_length_reg <= enq_length_reg;
      req_prof_reg   <= enq_prof;
      req_port_reg   <= enq_port_reg;
      req_prio_reg   <= enq_prio_reg;
      req_dest_reg   <= enq_dest_reg;
      req_queue_reg  <= enq_queue_reg;
      req_qsel_reg   <= {NUM_PORTS{enq_qsel}};
    end

  // ==========================================================================
  // Precompute stage
  // ==========================================================================
  // Request checks
  wire [NCELL_W-1:0] req_ncells = req_length_reg[LEN_W-1:`RP_CELL_SHIFT] +
                                  {{(NCELL_W - 1) {1'b0}}, |req_length_reg[`RP_CELL_SHIFT-1:0]};

  wire req_len_bad = (req_length_reg == {LEN_W{1'b0}}) | (req_length_reg > MAX_LEN);
  wire req_port_bad = ({1'b0, req_port_reg} >= NUM_PORTS[PORT_W:0]);
  wire req_queue_bad = ({1'b0, req_queue_reg} >= QUEUES_PER_PORT[`RP_QUEUE_IN_W:0]);
  wire req_malformed = req_len_bad | req_port_bad | req_queue_bad | ~|req_dest_reg;

  wire [PGI_W-1:0] req_grp = req_port_bad ? {PGI_W{1'b0}} : {req_port_reg, req_prio_reg};
  wire [NUM_PG-1:0] req_sel;

  generate
    for (gp = 0; gp < NUM_PG; gp = gp + 1) begin : g_req_sel
      assign req_sel[gp] = (req_grp == gp);
    end
  endgenerate

  wire [QID_W-1:0] req_qidx = req_queue_bad ? {QID_W{1'b0}} : req_queue_reg[QID_W-1:0];

  // Profile
  wire [CNT_W-1:0] req_min = cfg_prof_min[req_prof_reg*CNT_W+:CNT_W];
  wire [CNT_W-1:0] req_hdrm = cfg_prof_hdrm[req_prof_reg*CNT_W+:CNT_W];
  wire [CNT_W-1:0] req_xoff = cfg_prof_xoff[req_prof_reg*CNT_W+:CNT_W];
  wire [CNT_W-1:0] req_xon = cfg_prof_xon[req_prof_reg*CNT_W+:CNT_W];
  wire req_lossless = cfg_lossless_mask[req_prio_reg];
  wire req_q_lossless = cfg_lossless_mask[cfg_prio_map[req_qidx*PRIO_W+:PRIO_W]];

  // Ingress limits less the packet
  wire signed [CMP_W-1:0] req_min_s = {{(CMP_W - CNT_W) {1'b0}}, req_min};
  wire signed [CMP_W-1:0] req_hdrm_s = {{(CMP_W - CNT_W) {1'b0}}, req_hdrm};
  wire signed [CMP_W-1:0] req_size_s = {{(CMP_W - CNT_W) {1'b0}}, cfg_shared_size};
  wire signed [CMP_W-1:0] req_n_s = {{(CMP_W - NCELL_W) {1'b0}}, req_ncells};

  wire signed [CMP_W-1:0] req_fit = req_min_s - req_n_s;
  wire signed [CMP_W-1:0] req_sh_full = req_size_s - req_n_s;
  wire signed [CMP_W-1:0] req_sh_part = req_size_s - req_n_s + req_min_s;
  wire signed [CMP_W-1:0] req_hd_full = req_hdrm_s - req_n_s;
  wire signed [CMP_W-1:0] req_hd_part = req_hdrm_s - req_n_s + req_min_s;

  // Egress limits less the packet, one per destination port
  wire [NUM_PORTS-1:0] req_cand;
  wire [NUM_PORTS*ALPHA_VALUES-1:0] req_alpha_hot;
  wire [NUM_PORTS*THR_W-1:0] req_thr;
  wire [NUM_PORTS*CMP_W-1:0] req_mark;

  generate
    for (gp = 0; gp < NUM_PORTS; gp = gp + 1) begin : g_req_dest
      localparam integer BASE = gp * QUEUES_PER_PORT;
      wire [QUEUES_PER_PORT-1:0] qsel = req_qsel_reg[BASE+:QUEUES_PER_PORT];
      reg [ALPHA_W-1:0] alpha;
      reg [CNT_W-1:0] mark;
      integer q;

      always @(*) begin
        alpha = {ALPHA_W{1'b0}};
        mark  = {CNT_W{1'b0}};
        for (q = 0; q < QUEUES_PER_PORT; q = q + 1) begin
          alpha = alpha | (cfg_q_alpha[(BASE+q)*ALPHA_W+:ALPHA_W] & {ALPHA_W{qsel[q]}});
          mark  = mark | (cfg_q_mark[(BASE+q)*CNT_W+:CNT_W] & {CNT_W{qsel[q]}});
        end
      end

      wire [THR_W-1:0] size_w = {{(THR_W - CNT_W) {1'b0}}, cfg_shared_size};
      wire [THR_W-1:0] ncells_w = {{(THR_W - NCELL_W) {1'b0}}, req_ncells};

      assign req_cand[gp] = req_dest_reg[gp] & ~|(q_dropmode[BASE+:QUEUES_PER_PORT] & qsel);
      for (gv = 0; gv < ALPHA_VALUES; gv = gv + 1) begin : g_alpha_hot
        assign req_alpha_hot[gp*ALPHA_VALUES+gv] = (alpha == gv);
      end
      assign req_thr[gp*THR_W+:THR_W]  = (size_w << alpha) - (ncells_w << QSHIFT);
      assign req_mark[gp*CMP_W+:CMP_W] = {{(CMP_W - CNT_W) {1'b0}}, mark} - req_n_s;
    end
  endgenerate

  // ==========================================================================
  // Precompute registers
  // ==========================================================================
  reg                              pre_valid_reg;
  reg                              pre_malformed_reg;
  reg [               NCELL_W-1:0] pre_ncells_reg;
  reg [                 LEN_W-1:0] pre_length_reg;
  reg [                PORT_W-1:0] pre_port_reg;
  reg [                PRIO_W-1:0] pre_prio_reg;
  reg [                 PGI_W-1:0] pre_grp_reg;
  reg [                NUM_PG-1:0] pre_sel_reg;
  // Copies of the group select for the shared and headroom reads, which keep
  // each copy near 16 loads
  reg [                NUM_PG-1:0] pre_sel_shared_reg;
  reg [                NUM_PG-1:0] pre_sel_hdrm_reg;
  reg [                 QID_W-1:0] pre_queue_reg;
  reg [            NUM_QUEUES-1:0] pre_qsel_reg;
  reg [             NUM_PORTS-1:0] pre_dest_reg;
  reg [             NUM_PORTS-1:0] pre_cand_reg;
  reg                              pre_lossless_reg;
  reg                              pre_q_lossless_reg;
  reg [                 CNT_W-1:0] pre_min_reg;
  reg [                 CNT_W-1:0] pre_xoff_reg;
  reg [                 CNT_W-1:0] pre_xon_reg;
  reg [                 CMP_W-1:0] pre_fit_reg;
  reg [                 CMP_W-1:0] pre_sh_full_reg;
  reg [                 CMP_W-1:0] pre_sh_part_reg;
  reg [                 CMP_W-1:0] pre_hd_full_reg;
  reg [                 CMP_W-1:0] pre_hd_part_reg;
  // The alpha of each destination is kept one-hot, so the shifts of the
  // decision stage are an AND-OR with no decode of a high-fanout select.
  reg [NUM_PORTS*ALPHA_VALUES-1:0] pre_alpha_hot_reg;
  reg [       NUM_PORTS*THR_W-1:0] pre_thr_reg;
  reg [       NUM_PORTS*CMP_W-1:0] pre_mark_reg;

  always @(posedge clk)
    if (!rst_n) pre_valid_reg <= 1'b0;
    else if (advance) pre_valid_reg <= req_valid_reg;

  always @(posedge clk)
    if (advance & req_valid_reg) begin
      pre_malformed_reg  <= req_malformed;
      pre_ncells_reg     <= req_ncells;
      pre_length_reg     <= req_length_reg;
      pre_port_reg       <= req_port_reg;
      pre_prio_reg       <= req_prio_reg;
      pre_grp_reg        <= req_grp;
      pre_sel_reg        <= req_sel;
      pre_sel_shared_reg <= req_sel;
      pre_sel_hdrm_reg   <= req_sel;
      pre_queue_reg      <= req_qidx;
      pre_qsel_reg       <= req_qsel_reg;
      pre_dest_reg       <= req_dest_reg;
      pre_cand_reg       <= req_cand;
      pre_lossless_reg   <= req_lossless;
      pre_q_lossless_reg <= req_q_lossless;
      pre_min_reg        <= req_min;
      pre_xoff_reg       <= req_xoff;
      pre_xon_reg        <= req_xon;
      pre_fit_reg        <= req_fit;
      pre_sh_full_reg    <= req_sh_full;
      pre_sh_part_reg    <= req_sh_part;
      pre_hd_full_reg    <= req_hd_full;
      pre_hd_part_reg    <= req_hd_part;
      pre_alpha_hot_reg  <= req_alpha_hot;
      pre_thr_reg        <= req_thr;
      pre_mark_reg       <= req_mark;
    end

  // ==========================================================================
  // Decision registers
  // ==========================================================================
  reg                   dec_valid_reg;
  reg                   dec_malformed_reg;
  reg                   dec_admit_reg;
  reg                   dec_ing_drop_reg;
  reg  [ NUM_PORTS-1:0] dec_adm_reg;
  reg  [ NUM_PORTS-1:0] dec_mark_reg;
  reg  [   NCELL_W-1:0] dec_min_reg;
  reg  [   NCELL_W-1:0] dec_excess_reg;
  reg                   dec_shared_reg;
  reg                   dec_hdrm_reg;
  reg  [   NCELL_W-1:0] dec_ncells_reg;
  reg  [     LEN_W-1:0] dec_length_reg;
  reg  [    PORT_W-1:0] dec_port_reg;
  reg  [    PRIO_W-1:0] dec_prio_reg;
  reg  [     PGI_W-1:0] dec_grp_reg;
  reg  [    NUM_PG-1:0] dec_sel_reg;
  reg  [     QID_W-1:0] dec_queue_reg;
  reg  [NUM_QUEUES-1:0] dec_qsel_reg;
  reg  [ NUM_PORTS-1:0] dec_dest_reg;
  reg                   dec_lossless_reg;

  // ==========================================================================
  // Commit stage
  // ==========================================================================
  wire                  commit_live = dec_valid_reg & dec_admit_reg;
  wire                  commit_pass = commit_live & ~commit_copy_fail;
  wire                  commit_fire = advance & commit_pass;
  wire                  commit_drop = ~dec_admit_reg | commit_copy_fail;

  // ==========================================================================
  // Decision stage
  // ==========================================================================
  // Stored XOFF of the group
  reg                   cur_xoff;

  always @(*) begin
    cur_xoff = 1'b0;
    for (g = 0; g < NUM_PG; g = g + 1) begin
      cur_xoff = cur_xoff | (buf_xoff[g] & pre_sel_reg[g]);
    end
  end

  wire signed [CMP_W-1:0] cur_min_s = {{(CMP_W - CNT_W) {1'b0}}, cur_min_used};
  wire signed [CMP_W-1:0] cur_shared_s = {{(CMP_W - CNT_W) {1'b0}}, cur_shared_used};
  wire signed [CMP_W-1:0] cur_hdrm_s = {{(CMP_W - CNT_W) {1'b0}}, cur_hdrm_used};

  wire signed [CMP_W-1:0] cur_total_s = {{(CMP_W - CNT_W) {1'b0}}, cur_total};
  wire signed [CMP_W-1:0] cur_total_min_s = cur_total_s + cur_min_s;
  wire signed [CMP_W-1:0] cur_hdrm_min_s = cur_hdrm_s + cur_min_s;
  wire signed [CMP_W-1:0] lim_min_s = {{(CMP_W - CNT_W) {1'b0}}, pre_min_reg};
  wire signed [CMP_W-1:0] lim_xoff_s = {{(CMP_W - CNT_W) {1'b0}}, pre_xoff_reg};
  wire signed [CMP_W-1:0] lim_xon_s = {{(CMP_W - CNT_W) {1'b0}}, pre_xon_reg};

  // XOFF held from the last cycle
  // The level register follows the counts a cycle late, so its clear condition
  // is taken again on the counts the decision sees. Only the set condition
  // depends on the charges in flight, because a charge never clears XOFF.
  wire xoff_clear_now = (cur_shared_s <= lim_xon_s) & (cur_hdrm_used == {CNT_W{1'b0}});
  wire xoff_kept = cur_xoff & ~xoff_clear_now;

  // Charges held in the commit stage
  wire commit_same_grp = commit_live & (dec_grp_reg == pre_grp_reg);
  wire commit_same_queue = commit_live & (dec_queue_reg == pre_queue_reg);
  wire [NCELL_W-1:0] prior_min = commit_same_grp ? dec_min_reg : {NCELL_W{1'b0}};
  wire [NCELL_W-1:0] commit_shared = dec_shared_reg ? dec_excess_reg : {NCELL_W{1'b0}};
  wire [NCELL_W-1:0] commit_hdrm = dec_hdrm_reg ? dec_excess_reg : {NCELL_W{1'b0}};
  wire [NCELL_W-1:0] prior_shared = commit_same_grp ? commit_shared : {NCELL_W{1'b0}};
  wire [NCELL_W-1:0] prior_hdrm = commit_same_grp ? commit_hdrm : {NCELL_W{1'b0}};
  wire [NCELL_W-1:0] prior_total = commit_live ? commit_shared : {NCELL_W{1'b0}};

  // The decision is formed twice, with and without the charges held in the
  // commit stage, because the copy check that settles them ends late in the cycle.
  wire [1:0] variant_shared;
  wire [1:0] variant_hdrm;
  wire [1:0] variant_ing_ok;
  wire [1:0] variant_admit;
  wire [2*NCELL_W-1:0] variant_min;
  wire [2*NCELL_W-1:0] variant_excess;
  wire [2*NUM_PORTS-1:0] variant_adm;
  wire [2*NUM_PORTS-1:0] variant_mark;

  generate
    for (gv = 0; gv < 2; gv = gv + 1) begin : g_var
      wire [NCELL_W-1:0] extra_min = (gv == 1) ? prior_min : {NCELL_W{1'b0}};
      wire [NCELL_W-1:0] extra_shared = (gv == 1) ? prior_shared : {NCELL_W{1'b0}};
      wire [NCELL_W-1:0] extra_hdrm = (gv == 1) ? prior_hdrm : {NCELL_W{1'b0}};
      wire [NCELL_W-1:0] extra_total = (gv == 1) ? prior_total : {NCELL_W{1'b0}};

      wire signed [CMP_W-1:0] extra_min_s = {{(CMP_W - NCELL_W) {1'b0}}, extra_min};
      wire signed [CMP_W-1:0] extra_shared_s = {{(CMP_W - NCELL_W) {1'b0}}, extra_shared};
      wire signed [CMP_W-1:0] extra_hdrm_s = {{(CMP_W - NCELL_W) {1'b0}}, extra_hdrm};
      wire signed [CMP_W-1:0] extra_total_s = {{(CMP_W - NCELL_W) {1'b0}}, extra_total};

      // Ingress placement
      wire fits = cur_min_s <= $signed(pre_fit_reg) - extra_min_s;
      wire above_min = cur_min_s >= lim_min_s - extra_min_s;
      wire shared_full = cur_total_s <= $signed(pre_sh_full_reg) - extra_total_s;
      wire shared_part = cur_total_min_s <= $signed(pre_sh_part_reg) - extra_total_s - extra_min_s;
      wire hdrm_full = cur_hdrm_s <= $signed(pre_hd_full_reg) - extra_hdrm_s;
      wire hdrm_part = cur_hdrm_min_s <= $signed(pre_hd_part_reg) - extra_hdrm_s - extra_min_s;
      wire shared_ok = above_min ? shared_full : shared_part;
      wire hdrm_ok = above_min ? hdrm_full : hdrm_part;
      wire xoff_now = xoff_kept | (cur_shared_s >= lim_xoff_s - extra_shared_s) |
                      (cur_hdrm_used != {CNT_W{1'b0}}) | (extra_hdrm != {NCELL_W{1'b0}});

      wire place_shared = ~fits & shared_ok & (~pre_lossless_reg | ~xoff_now);
      wire place_hdrm = ~fits & ~place_shared & pre_lossless_reg & hdrm_ok;
      wire ing_ok = fits | place_shared | place_hdrm;

      // Below n whenever it is used, so the low bits suffice
      wire [NCELL_W-1:0] min_room = pre_min_reg[NCELL_W-1:0] - cur_min_used[NCELL_W-1:0] -
                                    extra_min;
      wire [NCELL_W-1:0] to_min = fits ? pre_ncells_reg : above_min ? {NCELL_W{1'b0}} : min_room;

      // n less the room, taken from the stored limit less n rather than from
      // to_min, to keep a subtract off the end of the decision
      wire [NCELL_W-1:0] excess_part = cur_min_used[NCELL_W-1:0] + extra_min -
                                       pre_fit_reg[NCELL_W-1:0];
      wire [NCELL_W-1:0] excess = fits ? {NCELL_W{1'b0}} : above_min ? pre_ncells_reg : excess_part;

      // Egress thresholds and marks
      wire [NUM_PORTS-1:0] pass;
      wire [NUM_PORTS-1:0] mark;

      for (gp = 0; gp < NUM_PORTS; gp = gp + 1) begin : g_dest
        wire [ALPHA_VALUES-1:0] alpha_hot = pre_alpha_hot_reg[gp*ALPHA_VALUES+:ALPHA_VALUES];
        wire [CNT_W-1:0] qused = dest_qused[gp*CNT_W+:CNT_W];
        wire [NCELL_W-1:0] extra_q = (gv == 1 && commit_same_queue && dec_adm_reg[gp]) ?
                                 dec_ncells_reg : {NCELL_W{1'b0}};

        wire [THR_W-1:0] qused_w = {{(THR_W - CNT_W) {1'b0}}, qused};
        wire [THR_W-1:0] total_w = {{(THR_W - CNT_W) {1'b0}}, cur_total};
        wire [THR_W-1:0] extra_q_w = {{(THR_W - NCELL_W) {1'b0}}, extra_q};
        wire [THR_W-1:0] extra_total_w = {{(THR_W - NCELL_W) {1'b0}}, extra_total};

        reg [THR_W-1:0] total_shifted;
        reg [THR_W-1:0] extra_total_shifted;
        integer a;

        always @(*) begin
          total_shifted = {THR_W{1'b0}};
          extra_total_shifted = {THR_W{1'b0}};
          for (a = 0; a < ALPHA_VALUES; a = a + 1) begin
            total_shifted = total_shifted | ((total_w << a) & {THR_W{alpha_hot[a]}});
            extra_total_shifted = extra_total_shifted |
                ((extra_total_w << a) & {THR_W{alpha_hot[a]}});
          end
        end

        wire signed [THR_W-1:0] load = (qused_w << QSHIFT) + total_shifted;
        wire signed [THR_W-1:0] limit = pre_thr_reg[gp*THR_W+:THR_W] - (extra_q_w << QSHIFT) -
                                        extra_total_shifted;
        wire thr_ok = (load <= limit);

        wire signed [CMP_W-1:0] qused_s = {{(CMP_W - CNT_W) {1'b0}}, qused};
        wire signed [CMP_W-1:0] extra_q_s = {{(CMP_W - NCELL_W) {1'b0}}, extra_q};

        assign pass[gp] = pre_cand_reg[gp] & (pre_q_lossless_reg | fits | thr_ok);
        assign mark[gp] = (qused_s > $signed(pre_mark_reg[gp*CMP_W+:CMP_W]) - extra_q_s);
      end

      wire [NUM_PORTS-1:0] adm = ing_ok ? pass : {NUM_PORTS{1'b0}};

      assign variant_shared[gv] = place_shared;
      assign variant_hdrm[gv] = place_hdrm;
      assign variant_ing_ok[gv] = ing_ok;
      assign variant_admit[gv] = |adm;
      assign variant_min[gv*NCELL_W+:NCELL_W] = to_min;
      assign variant_excess[gv*NCELL_W+:NCELL_W] = excess;
      assign variant_adm[gv*NUM_PORTS+:NUM_PORTS] = adm;
      assign variant_mark[gv*NUM_PORTS+:NUM_PORTS] = adm & mark;
    end
  endgenerate

  wire dec_pick = commit_pass;
  wire dec_well_formed = ~pre_malformed_reg;
  wire [NUM_PORTS-1:0] picked_adm = variant_adm[dec_pick*NUM_PORTS+:NUM_PORTS];
  wire [NUM_PORTS-1:0] picked_mark = variant_mark[dec_pick*NUM_PORTS+:NUM_PORTS];

  always @(posedge clk)
    if (!rst_n) dec_valid_reg <= 1'b0;
    else if (advance) dec_valid_reg <= pre_valid_reg;

  always @(posedge clk)
    if (advance & pre_valid_reg) begin
      dec_malformed_reg <= pre_malformed_reg;
      dec_admit_reg     <= dec_well_formed & variant_admit[dec_pick];
      dec_ing_drop_reg  <= dec_well_formed & ~variant_ing_ok[dec_pick];
      dec_adm_reg       <= dec_well_formed ? picked_adm : {NUM_PORTS{1'b0}};
      dec_mark_reg      <= dec_well_formed ? picked_mark : {NUM_PORTS{1'b0}};
      dec_min_reg       <= variant_min[dec_pick*NCELL_W+:NCELL_W];
      dec_excess_reg    <= variant_excess[dec_pick*NCELL_W+:NCELL_W];
      dec_shared_reg    <= variant_shared[dec_pick];
      dec_hdrm_reg      <= variant_hdrm[dec_pick];
      dec_ncells_reg    <= pre_ncells_reg;
      dec_length_reg    <= pre_length_reg;
      dec_port_reg      <= pre_port_reg;
      dec_prio_reg      <= pre_prio_reg;
      dec_grp_reg       <= pre_grp_reg;
      dec_sel_reg       <= pre_sel_reg;
      dec_queue_reg     <= pre_queue_reg;
      dec_qsel_reg      <= pre_qsel_reg;
      dec_dest_reg      <= pre_dest_reg;
      dec_lossless_reg  <= pre_lossless_reg;
    end

  // ==========================================================================
  // Decision output
  // ==========================================================================
  reg                  m_dec_drop_reg;
  reg  [  NCELL_W-1:0] m_dec_ncells_reg;
  reg  [    LEN_W-1:0] m_dec_len_reg;
  reg  [   PORT_W-1:0] m_dec_port_reg;
  reg  [   PRIO_W-1:0] m_dec_pg_reg;
  reg  [NUM_PORTS-1:0] m_dec_dest_reg;
  reg  [NUM_PORTS-1:0] m_dec_mark_reg;
  reg  [    QID_W-1:0] m_dec_queue_reg;

  wire                 out_drop = dec_malformed_reg | commit_drop;

  always @(posedge clk)
    if (!rst_n) out_valid_reg <= 1'b0;
    else if (advance) out_valid_reg <= dec_valid_reg;

  always @(posedge clk)
    if (advance & dec_valid_reg) begin
      m_dec_drop_reg   <= out_drop;
      m_dec_ncells_reg <= dec_malformed_reg ? {NCELL_W{1'b0}} : dec_ncells_reg;
      m_dec_len_reg    <= dec_length_reg;
      m_dec_port_reg   <= dec_port_reg;
      m_dec_pg_reg     <= dec_prio_reg;
      m_dec_dest_reg   <= out_drop ? {NUM_PORTS{1'b0}} : dec_adm_reg;
      m_dec_mark_reg   <= out_drop ? {NUM_PORTS{1'b0}} : dec_mark_reg;
      m_dec_queue_reg  <= dec_queue_reg;
    end

  assign m_dec_valid  = out_valid_reg;
  assign m_dec_drop   = m_dec_drop_reg;
  assign m_dec_ncells = m_dec_ncells_reg;
  assign m_dec_len    = m_dec_len_reg;
  assign m_dec_port   = m_dec_port_reg;
  assign m_dec_pg     = m_dec_pg_reg;
  assign m_dec_dest   = m_dec_dest_reg;
  assign m_dec_mark   = m_dec_mark_reg;
  assign m_dec_queue  = m_dec_queue_reg;

  // ==========================================================================
  // Events
  // ==========================================================================
  reg  [NUM_QUEUES-1:0] evt_q_drop_reg;
  reg  [NUM_QUEUES-1:0] evt_q_mark_reg;
  reg                   evt_malformed_reg;
  reg                   evt_lossless_drop_reg;
  reg                   evt_copy_drop_reg;

  wire                  commit_report = advance & dec_valid_reg & ~dec_malformed_reg;
  wire [ NUM_PORTS-1:0] commit_port_drop = dec_dest_reg & ({NUM_PORTS{commit_drop}} | ~dec_adm_reg);
  wire [ NUM_PORTS-1:0] commit_port_mark = commit_drop ? {NUM_PORTS{1'b0}} : dec_mark_reg;
  wire [NUM_QUEUES-1:0] evt_q_drop_next;
  wire [NUM_QUEUES-1:0] evt_q_mark_next;

  generate
    for (gp = 0; gp < NUM_PORTS; gp = gp + 1) begin : g_evt_port
      for (gq = 0; gq < QUEUES_PER_PORT; gq = gq + 1) begin : g_evt_queue
        localparam integer LOCAL_Q = gq;
        wire hit = commit_report & (dec_queue_reg == LOCAL_Q[QID_W-1:0]);
        assign evt_q_drop_next[gp*QUEUES_PER_PORT+gq] = hit & commit_port_drop[gp];
        assign evt_q_mark_next[gp*QUEUES_PER_PORT+gq] = hit & commit_port_mark[gp];
      end
    end
  endgenerate

  wire evt_malformed_next = advance & dec_valid_reg & dec_malformed_reg;
  wire commit_whole_drop = dec_ing_drop_reg | commit_copy_fail;
  wire evt_lossless_drop_next = commit_report & dec_lossless_reg & commit_whole_drop;
  wire evt_copy_drop_next = commit_report & ~dec_lossless_reg & commit_copy_fail;
  wire evt_active = (|evt_q_drop_reg) | (|evt_q_mark_reg) | evt_malformed_reg |
                    evt_lossless_drop_reg | evt_copy_drop_reg;
  wire evt_en = commit_report | evt_active | evt_malformed_next;

  always @(posedge clk)
    if (!rst_n) begin
      evt_q_drop_reg        <= {NUM_QUEUES{1'b0}};
      evt_q_mark_reg        <= {NUM_QUEUES{1'b0}};
      evt_malformed_reg     <= 1'b0;
      evt_lossless_drop_reg <= 1'b0;
      evt_copy_drop_reg     <= 1'b0;
    end else if (evt_en) begin
      evt_q_drop_reg        <= evt_q_drop_next;
      evt_q_mark_reg        <= evt_q_mark_next;
      evt_malformed_reg     <= evt_malformed_next;
      evt_lossless_drop_reg <= evt_lossless_drop_next;
      evt_copy_drop_reg     <= evt_copy_drop_next;
    end

  assign evt_q_drop        = evt_q_drop_reg;
  assign evt_q_mark        = evt_q_mark_reg;
  assign evt_malformed     = evt_malformed_reg;
  assign evt_lossless_drop = evt_lossless_drop_reg;
  assign evt_copy_drop     = evt_copy_drop_reg;
  assign stat_shared_used  = cur_total;

  // ==========================================================================
  // Ingress group counters
  // ==========================================================================
  rp_admit_grp #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_grp (
      .clk           (clk),
      .rst_n         (rst_n),
      .ird_valid     (ird_valid),
      .ird_port      (ird_port),
      .ird_pg        (ird_pg),
      .ird_cells     (ird_cells),
      .irw_valid     (irw_valid),
      .irw_port      (irw_port),
      .irw_pg        (irw_pg),
      .irw_cells     (irw_cells),
      .advance       (advance),
      .pre_valid     (pre_valid_reg),
      .pre_grp       (pre_grp_reg),
      .pre_sel_min   (pre_sel_reg),
      .pre_sel_shared(pre_sel_shared_reg),
      .pre_sel_hdrm  (pre_sel_hdrm_reg),
      .cur_min       (cur_min_used),
      .cur_shared    (cur_shared_used),
      .cur_hdrm      (cur_hdrm_used),
      .commit_live   (commit_live),
      .commit_fire   (commit_fire),
      .charge_grp    (dec_grp_reg),
      .charge_sel    (dec_sel_reg),
      .charge_min    (dec_min_reg),
      .charge_shared (commit_shared),
      .charge_hdrm   (commit_hdrm),
      .shared_used   (shared_used),
      .hdrm_used     (hdrm_used),
      .shared_total  (cur_total)
  );

  // ==========================================================================
  // Egress queue counters
  // ==========================================================================
  rp_admit_queue #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .erp_valid   (erp_valid),
      .erp_queue   (erp_queue),
      .erp_cells   (erp_cells),
      .erf_valid   (erf_valid),
      .erf_queue   (erf_queue),
      .erf_cells   (erf_cells),
      .commit_fire (commit_fire),
      .charge_adm  (dec_adm_reg),
      .charge_qsel (dec_qsel_reg),
      .charge_cells(dec_ncells_reg),
      .pre_qsel    (pre_qsel_reg),
      .dest_qused  (dest_qused)
  );

  // ==========================================================================
  // Copy pool
  // ==========================================================================
  rp_admit_copy #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_copy (
      .clk             (clk),
      .rst_n           (rst_n),
      .cprel_count     (cprel_count),
      .commit_live     (commit_live),
      .commit_fire     (commit_fire),
      .commit_lossless (dec_lossless_reg),
      .commit_adm      (dec_adm_reg),
      .copy_fail       (commit_copy_fail),
      .copy_xoff_set   (commit_copy_xoff),
      .copy_xon        (copy_xon),
      .cfg_copy_reserve(cfg_copy_reserve),
      .cfg_copy_xoff   (cfg_copy_xoff),
      .cfg_copy_xon    (cfg_copy_xon)
  );

  // ==========================================================================
  // XOFF levels
  // ==========================================================================
  wire [NUM_PG-1:0] copy_set = dec_sel_reg & {NUM_PG{advance & commit_copy_xoff}};

  rp_admit_xoff #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_xoff (
      .clk              (clk),
      .rst_n            (rst_n),
      .shared_used      (shared_used),
      .hdrm_used        (hdrm_used),
      .copy_set         (copy_set),
      .copy_xon         (copy_xon),
      .cfg_lossless_mask(cfg_lossless_mask),
      .cfg_prof_xoff    (cfg_prof_xoff),
      .cfg_prof_xon     (cfg_prof_xon),
      .cfg_pg_prof      (cfg_pg_prof),
      .buf_xoff         (buf_xoff),
      .xoff_level       (xoff_level)
  );

endmodule
