// ============================================================================
// rp_bufmgr_walker.v : release walker for detached and dead packets
// ============================================================================
`include "rp_tm_defs.vh"

module rp_bufmgr_walker #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    clk,
    rst_n,
    s_det_valid,
    s_det_ready,
    s_det_qd,
    s_det_count,
    s_dead_valid,
    s_dead_ready,
    s_dead_id,
    s_dead_len,
    s_dead_port,
    s_dead_pg,
    m_rd_valid,
    m_rd_ready,
    m_rd_cell,
    m_rd_rsp_valid,
    m_rd_rsp_data,
    free_valid,
    free_cell,
    m_wcr_valid,
    m_wcr_ready,
    m_wcr_copy,
    m_wcr_rsp_valid,
    m_wcr_rsp_id,
    m_wcr_rsp_qd,
    wcfree_valid,
    wcfree_copy,
    m_dec_valid,
    m_dec_ready,
    m_dec_id,
    irw_valid,
    irw_port,
    irw_pg,
    irw_cells
);

  // verilator lint_off UNUSEDPARAM
  // The shared width header defines more than this module uses.
  `include "rp_tm_params.vh"
  // verilator lint_on UNUSEDPARAM

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // detached lists
  input wire s_det_valid;
  output wire s_det_ready;
  input wire [QD_W-1:0] s_det_qd;
  input wire [CNT_W-1:0] s_det_count;

  // packets whose reference count reached zero
  input wire s_dead_valid;
  output wire s_dead_ready;
  input wire [CELL_W-1:0] s_dead_id;
  input wire [`RP_LEN_W-1:0] s_dead_len;
  input wire [PORT_W-1:0] s_dead_port;
  input wire [`RP_PG_W-1:0] s_dead_pg;

  // link reads
  output wire m_rd_valid;
  input wire m_rd_ready;
  output wire [CELL_W-1:0] m_rd_cell;
  input wire m_rd_rsp_valid;
  input wire [LINK_W-1:0] m_rd_rsp_data;

  // cell release
  output wire free_valid;
  output wire [CELL_W-1:0] free_cell;

  // copy reads and copy release
  output wire m_wcr_valid;
  input wire m_wcr_ready;
  output wire [COPY_W-1:0] m_wcr_copy;
  input wire m_wcr_rsp_valid;
  input wire [CELL_W-1:0] m_wcr_rsp_id;
  input wire [QD_W-1:0] m_wcr_rsp_qd;
  output wire wcfree_valid;
  output wire [COPY_W-1:0] wcfree_copy;

  // reference count decrements
  output wire m_dec_valid;
  input wire m_dec_ready;
  output wire [CELL_W-1:0] m_dec_id;

  // ingress release
  output wire irw_valid;
  output wire [PORT_W-1:0] irw_port;
  output wire [`RP_PG_W-1:0] irw_pg;
  output wire [`RP_NCELL_W-1:0] irw_cells;

  // ==========================================================================
  // States
  // ==========================================================================
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_ENTRY = 3'd1;
  localparam [STATE_W-1:0] ST_CELL = 3'd2;
  localparam [STATE_W-1:0] ST_WAIT = 3'd3;
  localparam [STATE_W-1:0] ST_COPY = 3'd4;
  localparam [STATE_W-1:0] ST_COPY_WAIT = 3'd5;
  localparam [STATE_W-1:0] ST_COPY_DEC = 3'd6;

  localparam [CNT_W-1:0] ONE_ENTRY = 1;
  localparam [`RP_NCELL_W-1:0] ONE_CELL = 1;

  reg [STATE_W-1:0] state_reg;
  reg [QD_W-1:0] qd_reg;
  reg [CNT_W-1:0] left_reg;
  reg [CELL_W-1:0] cell_reg;
  reg [`RP_NCELL_W-1:0] cells_left_reg;
  reg [`RP_NCELL_W-1:0] cells_reg;
  reg last_read_reg;
  reg [COPY_W-1:0] copy_reg;
  reg [CELL_W-1:0] copy_pkt_reg;

  // ==========================================================================
  // Entry fields
  // ==========================================================================
  wire qd_copy = qd_reg[QD_COPY_BIT];
  wire [ID_W-1:0] qd_id = qd_reg[QD_ID_LSB+:ID_W];
  wire [`RP_LEN_W-1:0] qd_len = qd_reg[QD_LEN_LSB+:`RP_LEN_W];
  wire [PORT_W-1:0] qd_port = qd_reg[QD_PORT_LSB+:PORT_W];
  wire [`RP_PG_W-1:0] qd_pg = qd_reg[QD_PG_LSB+:`RP_PG_W];

  wire len_tail = |qd_len[`RP_CELL_SHIFT-1:0];
  wire [`RP_NCELL_W-1:0] len_cells = qd_len[`RP_LEN_W-1:`RP_CELL_SHIFT]
                                   + {{(`RP_NCELL_W - 1) {1'b0}}, len_tail};
  wire [`RP_NCELL_W-1:0] entry_cells = (len_cells == {`RP_NCELL_W{1'b0}}) ? ONE_CELL : len_cells;

  wire more_entries = (left_reg != ONE_ENTRY);

  // ==========================================================================
  // Cell step
  // ==========================================================================
  // A next-cell response is used in the cycle it arrives, so a packet's
  // cells are read every two cycles.
  wire in_idle = (state_reg == ST_IDLE);
  wire in_cell = (state_reg == ST_CELL);
  wire in_wait = (state_reg == ST_WAIT);
  wire next_arrives = in_wait & m_rd_rsp_valid & ~last_read_reg;
  wire succ_arrives = in_wait & m_rd_rsp_valid & last_read_reg;

  wire at_cell = in_cell | next_arrives;
  wire [CELL_W-1:0] cur_cell = in_cell ? cell_reg : m_rd_rsp_data[CELL_W-1:0];
  wire [`RP_NCELL_W-1:0] cur_left = in_cell ? cells_left_reg : cells_left_reg - 1'b1;
  wire cur_last = (cur_left == ONE_CELL);
  wire cur_read = ~cur_last | more_entries;

  wire read_fire = at_cell & cur_read & m_rd_ready;
  wire read_stall = at_cell & cur_read & ~m_rd_ready;
  wire free_plain = at_cell & ~cur_read;
  wire cell_free = read_fire | free_plain;
  wire pkt_done = cell_free & cur_last;

  assign m_rd_valid = at_cell & cur_read;
  assign m_rd_cell  = cur_cell;

  // ==========================================================================
  // Copy step
  // ==========================================================================
  wire in_copy = (state_reg == ST_COPY);
  wire in_copy_wait = (state_reg == ST_COPY_WAIT);
  wire in_copy_dec = (state_reg == ST_COPY_DEC);
  wire copy_fire = in_copy & m_wcr_ready;
  wire copy_back = in_copy_wait & m_wcr_rsp_valid;
  wire dec_fire = in_copy_dec & m_dec_ready;

  assign m_wcr_valid = in_copy;
  assign m_wcr_copy  = qd_id[COPY_W-1:0];
  assign m_dec_valid = in_copy_dec;
  assign m_dec_id    = copy_pkt_reg;

  // ==========================================================================
  // Intake
  // ==========================================================================
  // A copy decrement that cannot enter a full dead-packet FIFO yields to the
  // dead packet at the FIFO head, because only this walker drains that FIFO.
  // The list walk is parked and resumes at its decrement afterwards.
  reg              parked_reg;
  reg  [ QD_W-1:0] parked_qd_reg;
  reg  [CNT_W-1:0] parked_left_reg;

  wire             take_det = in_idle & ~s_dead_valid & s_det_valid;
  wire             det_live = (s_det_count != {CNT_W{1'b0}});
  wire             park = in_copy_dec & ~m_dec_ready & s_dead_valid;
  wire             take_dead = (in_idle | park) & s_dead_valid;
  wire             resume = free_plain & parked_reg;

  assign s_dead_ready = in_idle | park;
  assign s_det_ready  = in_idle & ~s_dead_valid;

  wire [ID_W-1:0] dead_id = {{(ID_W - CELL_W) {1'b0}}, s_dead_id};
  wire [QD_W-1:0] dead_qd = {1'b0, dead_id, s_dead_len, s_dead_port, s_dead_pg, 1'b0};

  always @(posedge clk)
    if (!rst_n) parked_reg <= 1'b0;
    else if (park | resume) parked_reg <= park;

  always @(posedge clk)
    if (park) begin
      parked_qd_reg   <= qd_reg;
      parked_left_reg <= left_reg;
    end

  // ==========================================================================
  // State update
  // ==========================================================================
  reg [STATE_W-1:0] state_next;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: if (take_dead | (take_det & det_live)) state_next = ST_ENTRY;
      ST_ENTRY: state_next = qd_copy ? ST_COPY : ST_CELL;
      ST_CELL, ST_WAIT: begin
        if (succ_arrives) state_next = ST_ENTRY;
        else if (read_fire) state_next = ST_WAIT;
        else if (read_stall) state_next = ST_CELL;
        else if (free_plain) state_next = parked_reg ? ST_COPY_DEC : ST_IDLE;
      end
      ST_COPY: if (copy_fire) state_next = ST_COPY_WAIT;
      ST_COPY_WAIT: if (copy_back) state_next = ST_COPY_DEC;
      ST_COPY_DEC: begin
        if (dec_fire) state_next = more_entries ? ST_ENTRY : ST_IDLE;
        else if (park) state_next = ST_ENTRY;
      end
      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk)
    if (!rst_n) state_reg <= ST_IDLE;
    else if (state_next != state_reg) state_reg <= state_next;

  // Entry descriptor and count
  wire qd_en = take_dead | take_det | succ_arrives | (copy_back & more_entries) | resume;
  wire [QD_W-1:0] qd_next = take_dead ? dead_qd :
                            take_det ? s_det_qd :
                            succ_arrives ? m_rd_rsp_data :
                            resume ? parked_qd_reg : m_wcr_rsp_qd;

  always @(posedge clk) if (qd_en) qd_reg <= qd_next;

  wire left_en = take_dead | take_det | succ_arrives | dec_fire | resume;
  wire [CNT_W-1:0] left_next = take_dead ? ONE_ENTRY :
                               take_det ? s_det_count :
                               resume ? parked_left_reg : left_reg - 1'b1;

  always @(posedge clk)
    if (!rst_n) left_reg <= {CNT_W{1'b0}};
    else if (left_en) left_reg <= left_next;

  // Cell position
  wire entry_unicast = (state_reg == ST_ENTRY) & ~qd_copy;

  always @(posedge clk) if (entry_unicast) cells_reg <= entry_cells;

  always @(posedge clk)
    if (entry_unicast | at_cell) begin
      cell_reg       <= entry_unicast ? qd_id[CELL_W-1:0] : cur_cell;
      cells_left_reg <= entry_unicast ? entry_cells : cur_left;
    end

  always @(posedge clk) if (read_fire) last_read_reg <= cur_last;

  // Copy entry
  always @(posedge clk) if (copy_fire) copy_reg <= qd_id[COPY_W-1:0];

  always @(posedge clk) if (copy_back) copy_pkt_reg <= m_wcr_rsp_id;

  // ==========================================================================
  // Releases
  // ==========================================================================
  reg                   free_valid_reg;
  reg [     CELL_W-1:0] free_cell_reg;
  reg                   wcfree_valid_reg;
  reg [     COPY_W-1:0] wcfree_copy_reg;
  reg                   irw_valid_reg;
  reg [     PORT_W-1:0] irw_port_reg;
  reg [   `RP_PG_W-1:0] irw_pg_reg;
  reg [`RP_NCELL_W-1:0] irw_cells_reg;

  always @(posedge clk)
    if (!rst_n) free_valid_reg <= 1'b0;
    else if (cell_free | free_valid_reg) free_valid_reg <= cell_free;

  always @(posedge clk) if (cell_free) free_cell_reg <= cur_cell;

  always @(posedge clk)
    if (!rst_n) wcfree_valid_reg <= 1'b0;
    else if (dec_fire | wcfree_valid_reg) wcfree_valid_reg <= dec_fire;

  always @(posedge clk) if (dec_fire) wcfree_copy_reg <= copy_reg;

  always @(posedge clk)
    if (!rst_n) irw_valid_reg <= 1'b0;
    else if (pkt_done | irw_valid_reg) irw_valid_reg <= pkt_done;

  always @(posedge clk)
    if (pkt_done) begin
      irw_port_reg  <= qd_port;
      irw_pg_reg    <= qd_pg;
      irw_cells_reg <= cells_reg;
    end

  assign free_valid   = free_valid_reg;
  assign free_cell    = free_cell_reg;
  assign wcfree_valid = wcfree_valid_reg;
  assign wcfree_copy  = wcfree_copy_reg;
  assign irw_valid    = irw_valid_reg;
  assign irw_port     = irw_port_reg;
  assign irw_pg       = irw_pg_reg;
  assign irw_cells    = irw_cells_reg;

endmodule
