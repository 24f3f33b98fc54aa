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
  localparam REL_W = NCELL_W + 1;
  localparam CMP_W = CNT_W + 3;
  localparam THR_W = CNT_W + 10;
  localparam QSHIFT = 4;
  localparam NCOPY_W = $clog2(NUM_PORTS + 1);
  localparam COPY_CMP_W = COPY_CNT_W + 2;
  localparam ARITH_W = ((CNT_W > REL_W) ? CNT_W : REL_W) + 1;

  localparam [LEN_W-1:0] MAX_LEN = `RP_MAX_LEN;
  localparam integer COPY_TOTAL_I = COPY_ENTRIES;
  localparam [COPY_CNT_W-1:0] COPY_TOTAL = COPY_TOTAL_I[COPY_CNT_W-1:0];

  integer i;
  integer g;
  genvar gp, gq, gv;

  // ==========================================================================
  // Pipeline control
  // ==========================================================================
  // Every stage moves together, so a stall holds the whole pipeline and the
  // decision stage is evaluated again in each stalled cycle.
  reg  out_valid_reg;
  wire advance = ~out_valid_reg | m_dec_ready;

  assign s_enq_ready = advance;

  // ==========================================================================
  // Counter state
  // ==========================================================================
  reg [    NUM_PG*CNT_W-1:0] min_used_reg;
  reg [    NUM_PG*CNT_W-1:0] shared_used_reg;
  reg [    NUM_PG*CNT_W-1:0] hdrm_used_reg;
  reg [           CNT_W-1:0] shared_total_reg;
  reg [           REL_W-1:0] shared_pend_reg;
  reg [NUM_QUEUES*CNT_W-1:0] qused_reg;
  reg [      COPY_CNT_W-1:0] copies_used_reg;
  reg [          NUM_PG-1:0] buf_xoff_reg;
  reg [          NUM_PG-1:0] copy_xoff_reg;

  assign xoff_level       = buf_xoff_reg | copy_xoff_reg;
  assign stat_shared_used = shared_total_reg;

  // ==========================================================================
  // Request capture
  // ==========================================================================
  reg                      enq_valid_reg;
  reg [         LEN_W-1:0] enq_length_reg;
  reg [        PORT_W-1:0] enq_port_reg;
  reg [        PRIO_W-1:0] enq_prio_reg;
  reg [     NUM_PORTS-1:0] enq_dest_reg;
  reg [`RP_QUEUE_IN_W-1:0] enq_queue_reg;

  reg                      req_valid_reg;
  reg [         LEN_W-1:0] req_length_reg;
  reg [        PROF_W-1:0] req_prof_reg;
  reg [        PORT_W-1:0] req_port_reg;
  reg [        PRIO_W-1:0] req_prio_reg;
  reg [     NUM_PORTS-1:0] req_dest_reg;
  reg [`RP_QUEUE_IN_W-1:0] req_queue_reg;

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
  // The profile index is registered a stage ahead of the limits it selects,
  // because the group mux and the limit arithmetic do not fit one cycle. The
  // stage also delays requests to meet releases, which reach the counters one
  // cycle after they arrive, in the same order as at the ports.
  wire enq_port_bad = ({1'b0, enq_port_reg} >= NUM_PORTS[PORT_W:0]);
  wire [PGI_W-1:0] enq_grp = enq_port_bad ? {PGI_W{1'b0}} : {enq_port_reg, enq_prio_reg};
  wire [PROF_W-1:0] enq_prof = cfg_pg_prof[enq_grp*PROF_W+:PROF_W];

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
    end

  // ==========================================================================
  // Release capture
  // ==========================================================================
  reg ird_valid_reg;
  reg [PORT_W-1:0] ird_port_reg;
  reg [PRIO_W-1:0] ird_pg_reg;
  reg [NCELL_W-1:0] ird_cells_reg;
  reg irw_valid_reg;
  reg [PORT_W-1:0] irw_port_reg;
  reg [PRIO_W-1:0] irw_pg_reg;
  reg [NCELL_W-1:0] irw_cells_reg;
  reg erp_valid_reg;
  reg [GQ_W-1:0] erp_queue_reg;
  reg [NCELL_W-1:0] erp_cells_reg;
  reg erf_valid_reg;
  reg [GQ_W-1:0] erf_queue_reg;
  reg [CNT_W-1:0] erf_cells_reg;
  reg [1:0] cprel_count_reg;
  reg [NUM_PG-1:0] ird_sel_reg;
  reg [NUM_PG-1:0] irw_sel_reg;

  wire release_in = ird_valid | irw_valid | erp_valid | erf_valid | (|cprel_count);
  wire release_held = ird_valid_reg | irw_valid_reg | erp_valid_reg | erf_valid_reg |
                      (|cprel_count_reg);

  always @(posedge clk)
    if (!rst_n) begin
      ird_valid_reg   <= 1'b0;
      irw_valid_reg   <= 1'b0;
      erp_valid_reg   <= 1'b0;
      erf_valid_reg   <= 1'b0;
      cprel_count_reg <= 2'd0;
    end else if (release_in | release_held) begin
      ird_valid_reg   <= ird_valid;
      irw_valid_reg   <= irw_valid;
      erp_valid_reg   <= erp_valid;
      erf_valid_reg   <= erf_valid;
      cprel_count_reg <= cprel_count;
    end

  // Group selects are decoded here, so the counter reads below are AND-OR
  // trees on flops rather than muxes behind a decoder.
  wire [NUM_PG-1:0] ird_sel_next;
  wire [NUM_PG-1:0] irw_sel_next;

  generate
    for (gp = 0; gp < NUM_PG; gp = gp + 1) begin : g_rel_sel
      assign ird_sel_next[gp] = ({ird_port, ird_pg} == gp);
      assign irw_sel_next[gp] = ({irw_port, irw_pg} == gp);
    end
  endgenerate

  always @(posedge clk)
    if (ird_valid) begin
      ird_port_reg  <= ird_port;
      ird_pg_reg    <= ird_pg;
      ird_cells_reg <= ird_cells;
      ird_sel_reg   <= ird_sel_next;
    end

  always @(posedge clk)
    if (irw_valid) begin
      irw_port_reg  <= irw_port;
      irw_pg_reg    <= irw_pg;
      irw_cells_reg <= irw_cells;
      irw_sel_reg   <= irw_sel_next;
    end

  always @(posedge clk)
    if (erp_valid) begin
      erp_queue_reg <= erp_queue;
      erp_cells_reg <= erp_cells;
    end

  always @(posedge clk)
    if (erf_valid) begin
      erf_queue_reg <= erf_queue;
      erf_cells_reg <= erf_cells;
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
  wire [NUM_PORTS-1:0] req_dest_clean = req_dest_reg;
  wire req_malformed = req_len_bad | req_port_bad | req_queue_bad | ~|req_dest_clean;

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
  wire [NUM_PORTS*ALPHA_W-1:0] req_alpha;
  wire [NUM_PORTS*THR_W-1:0] req_thr;
  wire [NUM_PORTS*CMP_W-1:0] req_mark;

  generate
    for (gp = 0; gp < NUM_PORTS; gp = gp + 1) begin : g_req_dest
      localparam integer BASE = gp * QUEUES_PER_PORT;
      wire [GQ_W-1:0] dest_queue = BASE[GQ_W-1:0] + {{(GQ_W - QID_W) {1'b0}}, req_qidx};
      wire [ALPHA_W-1:0] alpha = cfg_q_alpha[dest_queue*ALPHA_W+:ALPHA_W];
      wire [CNT_W-1:0] mark = cfg_q_mark[dest_queue*CNT_W+:CNT_W];
      wire [THR_W-1:0] size_w = {{(THR_W - CNT_W) {1'b0}}, cfg_shared_size};
      wire [THR_W-1:0] ncells_w = {{(THR_W - NCELL_W) {1'b0}}, req_ncells};

      assign req_cand[gp] = req_dest_clean[gp] & ~q_dropmode[dest_queue];
      assign req_alpha[gp*ALPHA_W+:ALPHA_W] = alpha;
      assign req_thr[gp*THR_W+:THR_W] = (size_w << alpha) - (ncells_w << QSHIFT);
      assign req_mark[gp*CMP_W+:CMP_W] = {{(CMP_W - CNT_W) {1'b0}}, mark} - req_n_s;
    end
  endgenerate

  // ==========================================================================
  // Precompute registers
  // ==========================================================================
  reg                         pre_valid_reg;
  reg                         pre_malformed_reg;
  reg [          NCELL_W-1:0] pre_ncells_reg;
  reg [            LEN_W-1:0] pre_length_reg;
  reg [           PORT_W-1:0] pre_port_reg;
  reg [           PRIO_W-1:0] pre_prio_reg;
  reg [            PGI_W-1:0] pre_grp_reg;
  reg [           NUM_PG-1:0] pre_sel_reg;
  reg [            QID_W-1:0] pre_queue_reg;
  reg [        NUM_PORTS-1:0] pre_dest_reg;
  reg [        NUM_PORTS-1:0] pre_cand_reg;
  reg                         pre_lossless_reg;
  reg                         pre_q_lossless_reg;
  reg [            CNT_W-1:0] pre_min_reg;
  reg [            CNT_W-1:0] pre_xoff_reg;
  reg [            CNT_W-1:0] pre_xon_reg;
  reg [            CMP_W-1:0] pre_fit_reg;
  reg [            CMP_W-1:0] pre_sh_full_reg;
  reg [            CMP_W-1:0] pre_sh_part_reg;
  reg [            CMP_W-1:0] pre_hd_full_reg;
  reg [            CMP_W-1:0] pre_hd_part_reg;
  reg [NUM_PORTS*ALPHA_W-1:0] pre_alpha_reg;
  reg [  NUM_PORTS*THR_W-1:0] pre_thr_reg;
  reg [  NUM_PORTS*CMP_W-1:0] pre_mark_reg;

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
      pre_queue_reg      <= req_qidx;
      pre_dest_reg       <= req_dest_clean;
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
      pre_alpha_reg      <= req_alpha;
      pre_thr_reg        <= req_thr;
      pre_mark_reg       <= req_mark;
    end

  // ==========================================================================
  // Decision registers
  // ==========================================================================
  reg                 dec_valid_reg;
  reg                 dec_malformed_reg;
  reg                 dec_admit_reg;
  reg                 dec_ing_drop_reg;
  reg [NUM_PORTS-1:0] dec_adm_reg;
  reg [NUM_PORTS-1:0] dec_mark_reg;
  reg [  NCELL_W-1:0] dec_min_reg;
  reg [  NCELL_W-1:0] dec_excess_reg;
  reg                 dec_shared_reg;
  reg                 dec_hdrm_reg;
  reg [  NCELL_W-1:0] dec_ncells_reg;
  reg [    LEN_W-1:0] dec_length_reg;
  reg [   PORT_W-1:0] dec_port_reg;
  reg [   PRIO_W-1:0] dec_prio_reg;
  reg [    PGI_W-1:0] dec_grp_reg;
  reg [   NUM_PG-1:0] dec_sel_reg;
  reg [    QID_W-1:0] dec_queue_reg;
  reg [NUM_PORTS-1:0] dec_dest_reg;
  reg                 dec_lossless_reg;

  // ==========================================================================
  // Commit stage: copy pool check
  // ==========================================================================
  reg [  NCOPY_W-1:0] commit_copies;
  always @(*) begin
    commit_copies = {NCOPY_W{1'b0}};
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      commit_copies = commit_copies + {{(NCOPY_W - 1) {1'b0}}, dec_adm_reg[i]};
    end
  end

  wire commit_live = dec_valid_reg & dec_admit_reg;
  wire commit_multi = (commit_copies > {{(NCOPY_W - 1) {1'b0}}, 1'b1});

  wire signed [COPY_CMP_W-1:0] commit_copies_s = {{(COPY_CMP_W - NCOPY_W) {1'b0}}, commit_copies};
  wire signed [COPY_CMP_W-1:0] copies_free = {2'b00, COPY_TOTAL} - {2'b00, copies_used_reg};
  wire signed [COPY_CMP_W-1:0] copies_over_reserve = copies_free - {2'b00, cfg_copy_reserve};
  wire signed [COPY_CMP_W-1:0] copies_over_xoff = copies_free - {2'b00, cfg_copy_xoff};

  wire copy_fit_lossless = (commit_copies_s <= copies_free);
  wire copy_fit_lossy = (commit_copies_s < copies_over_reserve);
  wire commit_copy_ok = dec_lossless_reg ? copy_fit_lossless : copy_fit_lossy;
  wire commit_copy_fail = commit_live & commit_multi & ~commit_copy_ok;
  wire copy_below_xoff = (commit_copies_s > copies_over_xoff);
  wire commit_copy_xoff = commit_live & commit_multi & dec_lossless_reg & copy_below_xoff;
  wire copy_xon = (copies_free > {2'b00, cfg_copy_xon});

  wire commit_pass = commit_live & ~commit_copy_fail;
  wire commit_fire = advance & commit_pass;
  wire commit_drop = ~dec_admit_reg | commit_copy_fail;

  // ==========================================================================
  // Decision stage
  // ==========================================================================
  // Committed counts of the group
  // A release reaches these counts at the end of the cycle after it arrives,
  // which the extra request stage matches. The group select is one-hot from
  // the precompute stage, so the reads are AND-OR trees on flops.
  reg [CNT_W-1:0] cur_min_used, cur_shared_used, cur_hdrm_used;
  reg cur_xoff;

  always @(*) begin
    cur_min_used    = {CNT_W{1'b0}};
    cur_shared_used = {CNT_W{1'b0}};
    cur_hdrm_used   = {CNT_W{1'b0}};
    cur_xoff        = 1'b0;
    for (g = 0; g < NUM_PG; g = g + 1) begin
      cur_min_used = cur_min_used | (min_used_reg[g*CNT_W+:CNT_W] & {CNT_W{pre_sel_reg[g]}});
      cur_shared_used = cur_shared_used |
                        (shared_used_reg[g*CNT_W+:CNT_W] & {CNT_W{pre_sel_reg[g]}});
      cur_hdrm_used = cur_hdrm_used | (hdrm_used_reg[g*CNT_W+:CNT_W] & {CNT_W{pre_sel_reg[g]}});
      cur_xoff = cur_xoff | (buf_xoff_reg[g] & pre_sel_reg[g]);
    end
  end

  wire signed [CMP_W-1:0] cur_min_s = {{(CMP_W - CNT_W) {1'b0}}, cur_min_used};
  wire signed [CMP_W-1:0] cur_shared_s = {{(CMP_W - CNT_W) {1'b0}}, cur_shared_used};
  wire signed [CMP_W-1:0] cur_hdrm_s = {{(CMP_W - CNT_W) {1'b0}}, cur_hdrm_used};

  // Pool total without the cells released last cycle
  // verilator lint_off UNUSEDSIGNAL
  // The total never falls below the cells pending, so the top bit is zero.
  wire [ARITH_W-1:0] cur_total_w = {{(ARITH_W - CNT_W) {1'b0}}, shared_total_reg} -
                                   {{(ARITH_W - REL_W) {1'b0}}, shared_pend_reg};
  // verilator lint_on UNUSEDSIGNAL
  wire [CNT_W-1:0] cur_total = cur_total_w[CNT_W-1:0];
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

      // Egress thresholds and marks
      wire [NUM_PORTS-1:0] pass;
      wire [NUM_PORTS-1:0] mark;

      for (gp = 0; gp < NUM_PORTS; gp = gp + 1) begin : g_dest
        wire [ALPHA_W-1:0] alpha = pre_alpha_reg[gp*ALPHA_W+:ALPHA_W];
        localparam integer BASE = gp * QUEUES_PER_PORT;
        wire [GQ_W-1:0] dest_queue = BASE[GQ_W-1:0] + {{(GQ_W - QID_W) {1'b0}}, pre_queue_reg};
        wire [CNT_W-1:0] qused = qused_reg[dest_queue*CNT_W+:CNT_W];
        wire [NCELL_W-1:0] extra_q = (gv == 1 && commit_same_queue && dec_adm_reg[gp]) ?
                                 dec_ncells_reg : {NCELL_W{1'b0}};

        wire [THR_W-1:0] qused_w = {{(THR_W - CNT_W) {1'b0}}, qused};
        wire [THR_W-1:0] total_w = {{(THR_W - CNT_W) {1'b0}}, cur_total};
        wire [THR_W-1:0] extra_q_w = {{(THR_W - NCELL_W) {1'b0}}, extra_q};
        wire [THR_W-1:0] extra_total_w = {{(THR_W - NCELL_W) {1'b0}}, extra_total};

        wire signed [THR_W-1:0] load = (qused_w << QSHIFT) + (total_w << alpha);
        wire signed [THR_W-1:0] limit = pre_thr_reg[gp*THR_W+:THR_W] - (extra_q_w << QSHIFT) -
                                        (extra_total_w << alpha);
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
      assign variant_excess[gv*NCELL_W+:NCELL_W] = pre_ncells_reg - to_min;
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

  // ==========================================================================
  // Ingress group counters
  // ==========================================================================
  // Three update slots per cycle: the group charged by the commit stage and the
  // groups of the two ingress releases. A release that lands on a group already
  // held by a slot is merged into that slot. Releases drain the committed counts,
  // and the charge of the same cycle is added after them.
  wire [PGI_W-1:0] charge_grp = dec_grp_reg;
  wire [PGI_W-1:0] ird_grp = {ird_port_reg, ird_pg_reg};
  wire [PGI_W-1:0] irw_grp = {irw_port_reg, irw_pg_reg};

  wire ird_on_charge = ird_valid_reg & commit_live & (ird_grp == charge_grp);
  wire irw_on_charge = irw_valid_reg & commit_live & (irw_grp == charge_grp);
  wire irw_on_ird = irw_valid_reg & ird_valid_reg & (irw_grp == ird_grp);

  wire charge_slot = commit_live;
  wire ird_slot = ird_valid_reg & ~ird_on_charge;
  wire irw_slot = irw_valid_reg & ~irw_on_charge & ~irw_on_ird;

  wire [REL_W-1:0] ird_cells_w = {1'b0, ird_cells_reg};
  wire [REL_W-1:0] irw_cells_w = {1'b0, irw_cells_reg};
  wire [REL_W-1:0] ird_to_charge = ird_on_charge ? ird_cells_w : {REL_W{1'b0}};
  wire [REL_W-1:0] irw_to_charge = irw_on_charge ? irw_cells_w : {REL_W{1'b0}};
  wire [REL_W-1:0] charge_rel = ird_to_charge + irw_to_charge;
  wire [REL_W-1:0] ird_rel = ird_cells_w + (irw_on_ird ? irw_cells_w : {REL_W{1'b0}});
  wire [REL_W-1:0] irw_rel = irw_cells_w;


  // Group reads
  reg [CNT_W-1:0] charge_cur_min, charge_cur_shared, charge_cur_hdrm;
  reg [CNT_W-1:0] ird_cur_min, ird_cur_shared, ird_cur_hdrm;
  reg [CNT_W-1:0] irw_cur_min, irw_cur_shared, irw_cur_hdrm;

  always @(*) begin
    charge_cur_min    = {CNT_W{1'b0}};
    charge_cur_shared = {CNT_W{1'b0}};
    charge_cur_hdrm   = {CNT_W{1'b0}};
    ird_cur_min       = {CNT_W{1'b0}};
    ird_cur_shared    = {CNT_W{1'b0}};
    ird_cur_hdrm      = {CNT_W{1'b0}};
    irw_cur_min       = {CNT_W{1'b0}};
    irw_cur_shared    = {CNT_W{1'b0}};
    irw_cur_hdrm      = {CNT_W{1'b0}};
    for (g = 0; g < NUM_PG; g = g + 1) begin
      charge_cur_min = charge_cur_min | (min_used_reg[g*CNT_W+:CNT_W] & {CNT_W{dec_sel_reg[g]}});
      charge_cur_shared = charge_cur_shared |
                          (shared_used_reg[g*CNT_W+:CNT_W] & {CNT_W{dec_sel_reg[g]}});
      charge_cur_hdrm = charge_cur_hdrm | (hdrm_used_reg[g*CNT_W+:CNT_W] & {CNT_W{dec_sel_reg[g]}});
      ird_cur_min = ird_cur_min | (min_used_reg[g*CNT_W+:CNT_W] & {CNT_W{ird_sel_reg[g]}});
      ird_cur_shared = ird_cur_shared | (shared_used_reg[g*CNT_W+:CNT_W] & {CNT_W{ird_sel_reg[g]}});
      ird_cur_hdrm = ird_cur_hdrm | (hdrm_used_reg[g*CNT_W+:CNT_W] & {CNT_W{ird_sel_reg[g]}});
      irw_cur_min = irw_cur_min | (min_used_reg[g*CNT_W+:CNT_W] & {CNT_W{irw_sel_reg[g]}});
      irw_cur_shared = irw_cur_shared | (shared_used_reg[g*CNT_W+:CNT_W] & {CNT_W{irw_sel_reg[g]}});
      irw_cur_hdrm = irw_cur_hdrm | (hdrm_used_reg[g*CNT_W+:CNT_W] & {CNT_W{irw_sel_reg[g]}});
    end
  end

  wire [CNT_W-1:0] kept_min, kept_shared, kept_hdrm, charged_min, charged_shared, charged_hdrm;
  wire [CNT_W-1:0] ird_next_min, ird_next_shared, ird_next_hdrm;
  wire [CNT_W-1:0] irw_next_min, irw_next_shared, irw_next_hdrm;
  wire [REL_W-1:0] charge_shared_rel, ird_shared_rel, irw_shared_rel;

  // verilator lint_off UNUSEDSIGNAL
  // The release split does not depend on the charge, so u_rel_kept supplies it.
  wire [REL_W-1:0] charged_shared_rel;
  // verilator lint_on UNUSEDSIGNAL

  rp_admit_rel #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_rel_kept (
      .cur_min    (charge_cur_min),
      .cur_shared (charge_cur_shared),
      .cur_hdrm   (charge_cur_hdrm),
      .rel_cells  (charge_rel),
      .add_min    ({NCELL_W{1'b0}}),
      .add_shared ({NCELL_W{1'b0}}),
      .add_hdrm   ({NCELL_W{1'b0}}),
      .next_min   (kept_min),
      .next_shared(kept_shared),
      .next_hdrm  (kept_hdrm),
      .shared_rel (charge_shared_rel)
  );

  rp_admit_rel #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_rel_charged (
      .cur_min    (charge_cur_min),
      .cur_shared (charge_cur_shared),
      .cur_hdrm   (charge_cur_hdrm),
      .rel_cells  (charge_rel),
      .add_min    (dec_min_reg),
      .add_shared (commit_shared),
      .add_hdrm   (commit_hdrm),
      .next_min   (charged_min),
      .next_shared(charged_shared),
      .next_hdrm  (charged_hdrm),
      .shared_rel (charged_shared_rel)
  );

  rp_admit_rel #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_rel_ird (
      .cur_min    (ird_cur_min),
      .cur_shared (ird_cur_shared),
      .cur_hdrm   (ird_cur_hdrm),
      .rel_cells  (ird_rel),
      .add_min    ({NCELL_W{1'b0}}),
      .add_shared ({NCELL_W{1'b0}}),
      .add_hdrm   ({NCELL_W{1'b0}}),
      .next_min   (ird_next_min),
      .next_shared(ird_next_shared),
      .next_hdrm  (ird_next_hdrm),
      .shared_rel (ird_shared_rel)
  );

  rp_admit_rel #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_rel_irw (
      .cur_min    (irw_cur_min),
      .cur_shared (irw_cur_shared),
      .cur_hdrm   (irw_cur_hdrm),
      .rel_cells  (irw_rel),
      .add_min    ({NCELL_W{1'b0}}),
      .add_shared ({NCELL_W{1'b0}}),
      .add_hdrm   ({NCELL_W{1'b0}}),
      .next_min   (irw_next_min),
      .next_shared(irw_next_shared),
      .next_hdrm  (irw_next_hdrm),
      .shared_rel (irw_shared_rel)
  );

  // The charged group is written whenever a packet sits in the commit stage,
  // with its kept counts if the packet does not commit. commit_fire settles
  // late, so it selects these values once rather than in every group's enable.
  wire [CNT_W-1:0] charge_min_next = commit_fire ? charged_min : kept_min;
  wire [CNT_W-1:0] charge_shared_next = commit_fire ? charged_shared : kept_shared;
  wire [CNT_W-1:0] charge_hdrm_next = commit_fire ? charged_hdrm : kept_hdrm;

  generate
    for (gp = 0; gp < NUM_PG; gp = gp + 1) begin : g_grp
      wire hit_charge = charge_slot & dec_sel_reg[gp];
      wire hit_ird = ird_slot & ird_sel_reg[gp];
      wire hit_irw = irw_slot & irw_sel_reg[gp];
      wire grp_en = hit_charge | hit_ird | hit_irw;

      wire [CNT_W-1:0] min_next = hit_charge ? charge_min_next :
                                  hit_ird ? ird_next_min : irw_next_min;
      wire [CNT_W-1:0] shared_next = hit_charge ? charge_shared_next :
                                     hit_ird ? ird_next_shared : irw_next_shared;
      wire [CNT_W-1:0] hdrm_next = hit_charge ? charge_hdrm_next :
                                   hit_ird ? ird_next_hdrm : irw_next_hdrm;

      always @(posedge clk)
        if (!rst_n) begin
          min_used_reg[gp*CNT_W+:CNT_W]    <= {CNT_W{1'b0}};
          shared_used_reg[gp*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
          hdrm_used_reg[gp*CNT_W+:CNT_W]   <= {CNT_W{1'b0}};
        end else if (grp_en) begin
          min_used_reg[gp*CNT_W+:CNT_W]    <= min_next;
          shared_used_reg[gp*CNT_W+:CNT_W] <= shared_next;
          hdrm_used_reg[gp*CNT_W+:CNT_W]   <= hdrm_next;
        end
    end
  endgenerate

  // ==========================================================================
  // Shared pool total
  // ==========================================================================
  // Released shared cells wait one cycle in shared_pend_reg before they leave
  // shared_total_reg, which keeps the release split off the total's adder.
  // Decisions read cur_total, so they see the exact total. A cycle releases at
  // most one packet from each ingress release channel, which REL_W bits hold.
  wire [REL_W-1:0] shared_rel_sum = (charge_slot ? charge_shared_rel : {REL_W{1'b0}}) +
                                    (ird_slot ? ird_shared_rel : {REL_W{1'b0}}) +
                                    (irw_slot ? irw_shared_rel : {REL_W{1'b0}});
  wire pend_en = ird_valid_reg | irw_valid_reg | (shared_pend_reg != {REL_W{1'b0}});

  always @(posedge clk)
    if (!rst_n) shared_pend_reg <= {REL_W{1'b0}};
    else if (pend_en) shared_pend_reg <= shared_rel_sum;

  wire [ARITH_W-1:0] total_w = {{(ARITH_W - CNT_W) {1'b0}}, shared_total_reg};
  wire [ARITH_W-1:0] pend_w = {{(ARITH_W - REL_W) {1'b0}}, shared_pend_reg};
  wire [ARITH_W-1:0] total_charge = {{(ARITH_W - NCELL_W) {1'b0}}, commit_shared};

  // Both sums are formed before the copy check settles commit_fire, which then
  // only drives the final select.
  // verilator lint_off UNUSEDSIGNAL
  // Counts stay below 2^CNT_W, so the top bits of the sums are zero.
  wire [ARITH_W-1:0] total_kept = total_w - pend_w;
  wire [ARITH_W-1:0] total_charged = total_w + total_charge - pend_w;
  wire [ARITH_W-1:0] total_next = commit_fire ? total_charged : total_kept;
  // verilator lint_on UNUSEDSIGNAL

  wire total_en = (commit_fire & dec_shared_reg) | (shared_pend_reg != {REL_W{1'b0}});

  always @(posedge clk)
    if (!rst_n) shared_total_reg <= {CNT_W{1'b0}};
    else if (total_en) shared_total_reg <= total_next[CNT_W-1:0];

  // ==========================================================================
  // Egress queue counters
  // ==========================================================================
  wire [ARITH_W-1:0] erp_rel = {{(ARITH_W - NCELL_W) {1'b0}}, erp_cells_reg};
  wire [ARITH_W-1:0] erf_rel = {{(ARITH_W - CNT_W) {1'b0}}, erf_cells_reg};
  wire [ARITH_W-1:0] q_charge = {{(ARITH_W - NCELL_W) {1'b0}}, dec_ncells_reg};

  // verilator lint_off UNUSEDSIGNAL
  // Counts stay below 2^CNT_W, so the top bits of the sums are zero.
  generate
    for (gp = 0; gp < NUM_PORTS; gp = gp + 1) begin : g_qport
      for (gq = 0; gq < QUEUES_PER_PORT; gq = gq + 1) begin : g_queue
        localparam integer GLOBAL_Q = gp * QUEUES_PER_PORT + gq;
        localparam integer LOCAL_Q = gq;
        wire hit_pick = erp_valid_reg & (erp_queue_reg == GLOBAL_Q[GQ_W-1:0]);
        wire hit_flush = erf_valid_reg & (erf_queue_reg == GLOBAL_Q[GQ_W-1:0]);
        wire charged = commit_fire & dec_adm_reg[gp] & (dec_queue_reg == LOCAL_Q[QID_W-1:0]);
        wire [ARITH_W-1:0] pick_rel = hit_pick ? erp_rel : {ARITH_W{1'b0}};
        wire [ARITH_W-1:0] flush_rel = hit_flush ? erf_rel : {ARITH_W{1'b0}};
        wire [ARITH_W-1:0] rel = pick_rel + flush_rel;
        wire [ARITH_W-1:0] count = {{(ARITH_W - CNT_W) {1'b0}}, qused_reg[GLOBAL_Q*CNT_W+:CNT_W]};
        wire [ARITH_W-1:0] q_next = charged ? count + q_charge - rel : count - rel;

        always @(posedge clk)
          if (!rst_n) qused_reg[GLOBAL_Q*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
          else if (charged | hit_pick | hit_flush)
            qused_reg[GLOBAL_Q*CNT_W+:CNT_W] <= q_next[CNT_W-1:0];
      end
    end
  endgenerate
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Copy pool
  // ==========================================================================
  wire copies_charged = commit_fire & commit_multi;
  wire [COPY_CNT_W-1:0] copies_rel = {{(COPY_CNT_W - 2) {1'b0}}, cprel_count_reg};
  wire [COPY_CNT_W-1:0] copies_add = {{(COPY_CNT_W - NCOPY_W) {1'b0}}, commit_copies};
  wire [COPY_CNT_W-1:0] copies_next = copies_charged ? copies_used_reg + copies_add - copies_rel :
                                      copies_used_reg - copies_rel;

  always @(posedge clk)
    if (!rst_n) copies_used_reg <= {COPY_CNT_W{1'b0}};
    else if (copies_charged | (cprel_count_reg != 2'd0)) copies_used_reg <= copies_next;

  // ==========================================================================
  // XOFF levels
  // ==========================================================================
  // Levels follow the committed counts one cycle later. A decision takes both
  // conditions again on its own view of the counts (xoff_kept, xoff_now).
  wire [NUM_PG-1:0] buf_xoff_next;
  wire [NUM_PG-1:0] copy_xoff_next;

  generate
    for (gp = 0; gp < NUM_PG; gp = gp + 1) begin : g_xoff
      wire [PROF_W-1:0] profile = cfg_pg_prof[gp*PROF_W+:PROF_W];
      wire [CNT_W-1:0] xoff_limit = cfg_prof_xoff[profile*CNT_W+:CNT_W];
      wire [CNT_W-1:0] xon_limit = cfg_prof_xon[profile*CNT_W+:CNT_W];
      wire [CNT_W-1:0] shared_used = shared_used_reg[gp*CNT_W+:CNT_W];
      wire hdrm_busy = (hdrm_used_reg[gp*CNT_W+:CNT_W] != {CNT_W{1'b0}});
      wire lossless = cfg_lossless_mask[gp%`RP_NUM_PRIO];
      wire set = (shared_used >= xoff_limit) | hdrm_busy;
      wire clear = (shared_used <= xon_limit) & ~hdrm_busy;
      wire copy_set = advance & commit_copy_xoff & dec_sel_reg[gp];

      assign buf_xoff_next[gp]  = lossless & (set | (buf_xoff_reg[gp] & ~clear));
      assign copy_xoff_next[gp] = lossless & (copy_set | (copy_xoff_reg[gp] & ~copy_xon));
    end
  endgenerate

  always @(posedge clk)
    if (!rst_n) buf_xoff_reg <= {NUM_PG{1'b0}};
    else if (buf_xoff_next != buf_xoff_reg) buf_xoff_reg <= buf_xoff_next;

  always @(posedge clk)
    if (!rst_n) copy_xoff_reg <= {NUM_PG{1'b0}};
    else if (copy_xoff_next != copy_xoff_reg) copy_xoff_reg <= copy_xoff_next;

endmodule
