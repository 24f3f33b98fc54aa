// ============================================================================
// rp_bufmgr_grant.v : cell grant sequencer
// ============================================================================
`include "rp_tm_defs.vh"

module rp_bufmgr_grant #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    clk,
    rst_n,
    s_dec_valid,
    s_dec_ready,
    s_dec_drop,
    s_dec_ncells,
    s_dec_len,
    s_dec_port,
    s_dec_pg,
    s_dec_dest,
    s_dec_mark,
    s_dec_queue,
    alloc_valid,
    alloc_cell,
    alloc_take,
    lw_valid,
    lw_ready,
    lw_cell,
    lw_next,
    m_grant_valid,
    m_grant_ready,
    m_grant_cell,
    m_grant_first,
    m_grant_last,
    m_grant_drop,
    m_pkt_valid,
    m_pkt_ready,
    m_pkt_id,
    m_pkt_last,
    m_pkt_len,
    m_pkt_port,
    m_pkt_pg,
    m_pkt_dest,
    m_pkt_mark,
    m_pkt_queue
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

  // admitted decisions
  input wire s_dec_valid;
  output wire s_dec_ready;
  input wire s_dec_drop;
  input wire [`RP_NCELL_W-1:0] s_dec_ncells;
  input wire [`RP_LEN_W-1:0] s_dec_len;
  input wire [PORT_W-1:0] s_dec_port;
  input wire [`RP_PG_W-1:0] s_dec_pg;
  input wire [NUM_PORTS-1:0] s_dec_dest;
  input wire [NUM_PORTS-1:0] s_dec_mark;
  input wire [QID_W-1:0] s_dec_queue;

  // free list
  input wire alloc_valid;
  input wire [CELL_W-1:0] alloc_cell;
  output wire alloc_take;

  // intra-packet link writes
  output wire lw_valid;
  input wire lw_ready;
  output wire [CELL_W-1:0] lw_cell;
  output wire [CELL_W-1:0] lw_next;

  // cell grants
  output wire m_grant_valid;
  input wire m_grant_ready;
  output wire [CELL_W-1:0] m_grant_cell;
  output wire m_grant_first;
  output wire m_grant_last;
  output wire m_grant_drop;

  // completed packets
  output wire m_pkt_valid;
  input wire m_pkt_ready;
  output wire [CELL_W-1:0] m_pkt_id;
  output wire [CELL_W-1:0] m_pkt_last;
  output wire [`RP_LEN_W-1:0] m_pkt_len;
  output wire [PORT_W-1:0] m_pkt_port;
  output wire [`RP_PG_W-1:0] m_pkt_pg;
  output wire [NUM_PORTS-1:0] m_pkt_dest;
  output wire [NUM_PORTS-1:0] m_pkt_mark;
  output wire [QID_W-1:0] m_pkt_queue;

  // ==========================================================================
  // Parameters
  // ==========================================================================
  localparam PKT_DEPTH = 4;
  localparam PKT_CNT_W = $clog2(PKT_DEPTH + 1);
  localparam FIELD_W = `RP_LEN_W + PORT_W + `RP_PG_W + 2 * NUM_PORTS + QID_W;
  localparam PKT_W = 2 * CELL_W + FIELD_W;

  localparam [`RP_NCELL_W-1:0] ONE_CELL = 1;
  localparam [PKT_CNT_W-1:0] PKT_LIMIT = PKT_DEPTH;

  // ==========================================================================
  // Load decision
  // ==========================================================================
  reg                    grant_valid_reg;
  reg  [     CELL_W-1:0] grant_cell_reg;
  reg                    grant_first_reg;
  reg                    grant_last_reg;
  reg                    grant_drop_reg;
  reg                    grant_end_reg;

  reg                    busy_reg;
  reg  [`RP_NCELL_W-1:0] remain_reg;
  reg  [     CELL_W-1:0] prev_reg;
  reg  [     CELL_W-1:0] id_reg;
  reg  [    FIELD_W-1:0] fields_reg;

  reg  [     CELL_W-1:0] hold_id_reg;
  reg  [     CELL_W-1:0] hold_last_reg;
  reg  [    FIELD_W-1:0] hold_fields_reg;

  wire [  PKT_CNT_W-1:0] pkt_count;

  // A completed packet is pushed at its last grant handshake, which cannot
  // wait. Its FIFO slot is reserved when the last beat is loaded.
  wire [  PKT_CNT_W-1:0] pkt_reserved = pkt_count + {{(PKT_CNT_W - 1) {1'b0}}, grant_end_reg};
  wire                   pkt_room = pkt_reserved < PKT_LIMIT;

  wire                   can_load = ~grant_valid_reg | m_grant_ready;
  wire                   grant_fire = grant_valid_reg & m_grant_ready;

  wire                   cont_last = (remain_reg == ONE_CELL);
  wire                   cont_ok = busy_reg & alloc_valid & lw_ready & (~cont_last | pkt_room);

  wire                   new_single = (s_dec_ncells <= ONE_CELL);
  wire                   new_ok = s_dec_drop | (alloc_valid & (~new_single | pkt_room));

  wire                   load_cont = can_load & cont_ok;
  wire                   load_new = can_load & ~busy_reg & s_dec_valid & new_ok;
  wire                   load_admit = load_new & ~s_dec_drop;
  wire                   load_end = (load_admit & new_single) | (load_cont & cont_last);

  assign s_dec_ready = can_load & ~busy_reg & new_ok;
  assign alloc_take  = load_cont | load_admit;

  assign lw_valid    = load_cont;
  assign lw_cell     = prev_reg;
  assign lw_next     = alloc_cell;

  // ==========================================================================
  // Grant register
  // ==========================================================================
  wire grant_load = load_cont | load_new;

  always @(posedge clk)
    if (!rst_n) grant_valid_reg <= 1'b0;
    else if (can_load) grant_valid_reg <= grant_load;

  always @(posedge clk)
    if (!rst_n) grant_end_reg <= 1'b0;
    else if (can_load) grant_end_reg <= load_end;

  always @(posedge clk)
    if (grant_load) begin
      grant_cell_reg  <= alloc_cell;
      grant_first_reg <= load_new;
      grant_last_reg  <= load_new ? (s_dec_drop | new_single) : cont_last;
      grant_drop_reg  <= load_new & s_dec_drop;
    end

  assign m_grant_valid = grant_valid_reg;
  assign m_grant_cell  = grant_cell_reg;
  assign m_grant_first = grant_first_reg;
  assign m_grant_last  = grant_last_reg;
  assign m_grant_drop  = grant_drop_reg;

  // ==========================================================================
  // Packet in progress
  // ==========================================================================
  wire start_multi = load_admit & ~new_single;
  wire busy_en = start_multi | (load_cont & cont_last);
  wire [FIELD_W-1:0] dec_fields = {
    s_dec_len, s_dec_port, s_dec_pg, s_dec_dest, s_dec_mark, s_dec_queue
  };
  wire [`RP_NCELL_W-1:0] remain_next = start_multi ? s_dec_ncells - 1'b1 : remain_reg - 1'b1;

  always @(posedge clk)
    if (!rst_n) busy_reg <= 1'b0;
    else if (busy_en) busy_reg <= start_multi;

  always @(posedge clk)
    if (start_multi | load_cont) begin
      remain_reg <= remain_next;
      prev_reg   <= alloc_cell;
    end

  always @(posedge clk)
    if (start_multi) begin
      id_reg     <= alloc_cell;
      fields_reg <= dec_fields;
    end

  // ==========================================================================
  // Completed packet
  // ==========================================================================
  always @(posedge clk)
    if (load_end) begin
      hold_id_reg     <= load_new ? alloc_cell : id_reg;
      hold_last_reg   <= alloc_cell;
      hold_fields_reg <= load_new ? dec_fields : fields_reg;
    end

  wire             pkt_push = grant_fire & grant_end_reg;
  wire [PKT_W-1:0] pkt_in = {hold_id_reg, hold_last_reg, hold_fields_reg};
  wire [PKT_W-1:0] pkt_out;
  wire             pkt_in_ready;

  rp_fifo #(
      .WIDTH(PKT_W),
      .DEPTH(PKT_DEPTH)
  ) u_pkt_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(pkt_push),
      .s_ready(pkt_in_ready),
      .s_data (pkt_in),
      .m_valid(m_pkt_valid),
      .m_ready(m_pkt_ready),
      .m_data (pkt_out),
      .count  (pkt_count)
  );

  assign {m_pkt_id, m_pkt_last, m_pkt_len, m_pkt_port, m_pkt_pg, m_pkt_dest, m_pkt_mark,
          m_pkt_queue} = pkt_out;

  // verilator lint_off UNUSEDSIGNAL
  // Room is reserved before the last beat loads, so s_ready is always high.
  wire unused_pkt_ready = pkt_in_ready;
  // verilator lint_on UNUSEDSIGNAL

endmodule
