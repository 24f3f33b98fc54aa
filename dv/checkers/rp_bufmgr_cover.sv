// ============================================================================
// rp_bufmgr_cover.sv : buffer manager cover points
// ============================================================================

`include "rp_tm_defs.vh"

module rp_bufmgr_cover #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         s_dec_valid,
    input logic                         s_dec_drop,
    input logic                         m_grant_valid,
    input logic                         m_grant_ready,
    input logic [$clog2(NUM_CELLS)-1:0] m_grant_cell,
    input logic                         m_grant_drop,
    input logic                         m_pkt_valid,
    input logic                         m_pkt_ready,
    input logic [$clog2(NUM_CELLS)-1:0] m_pkt_id,
    input logic [$clog2(NUM_CELLS)-1:0] m_pkt_last,
    input logic                         s_dsc_valid,
    input logic                         s_dsc_ready,
    input logic                         s_ltw_valid,
    input logic                         s_ltw_ready,
    input logic [$clog2(NUM_CELLS)-1:0] s_ltw_cell,
    input logic                         s_lrd_valid,
    input logic                         s_lrd_ready,
    input logic [$clog2(NUM_CELLS)-1:0] s_lrd_cell,
    input logic                         cfree_valid,
    input logic [$clog2(NUM_CELLS)-1:0] cfree_cell,
    input logic                         s_rdec_valid,
    input logic                         s_rdec_ready,
    input logic [$clog2(NUM_CELLS)-1:0] s_rdec_id,
    input logic [  $clog2(NUM_CELLS):0] stat_free_cells
);

  // Shared width table, not every entry is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BANK_W = 3;
  localparam IDLE_CYCLES = 64;

  logic grant;
  logic tail_write;
  logic decrement;

  assign grant      = m_grant_valid && m_grant_ready && !m_grant_drop;
  assign tail_write = s_ltw_valid && s_ltw_ready;
  assign decrement  = s_rdec_valid && s_rdec_ready;

  // ==========================================================================
  // Free list
  // ==========================================================================
  logic                         freed_before;
  logic [           CELL_W-1:0] freed_cell;
  logic                         deep_use;
  logic [$clog2(IDLE_CYCLES):0] idle_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freed_before <= 1'b0;
      deep_use     <= 1'b0;
      idle_cycles  <= '0;
    end else begin
      freed_before <= cfree_valid;
      freed_cell   <= cfree_cell;
      if (stat_free_cells + IDLE_CYCLES < NUM_CELLS) deep_use <= 1'b1;
      else if (idle_cycles == IDLE_CYCLES) deep_use <= 1'b0;
      if (stat_free_cells != NUM_CELLS) idle_cycles <= '0;
      else if (idle_cycles != IDLE_CYCLES) idle_cycles <= idle_cycles + 1'b1;
    end
  end

  cp_empty_freelist_meet :
  cover property (@(posedge clk) disable iff (!rst_n)
      stat_free_cells == '0 && cfree_valid && s_dec_valid && !s_dec_drop)
    rp_cover_pkg::hit("cp_empty_freelist_meet");

  cp_freed_granted_next :
  cover property (@(posedge clk) disable iff (!rst_n)
      grant && freed_before && m_grant_cell == freed_cell)
    rp_cover_pkg::hit("cp_freed_granted_next");

  cp_idle_after_deep_use :
  cover property (@(posedge clk) disable iff (!rst_n) deep_use && idle_cycles == IDLE_CYCLES - 1)
    rp_cover_pkg::hit("cp_idle_after_deep_use");

  // ==========================================================================
  // Link RAM
  // ==========================================================================
  // Last cells of multi-cell packets, until the cell is granted again
  logic [NUM_CELLS-1:0] multicell_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      multicell_last <= '0;
    end else begin
      if (grant) multicell_last[m_grant_cell] <= 1'b0;
      if (m_pkt_valid && m_pkt_ready && m_pkt_id != m_pkt_last) multicell_last[m_pkt_last] <= 1'b1;
    end
  end

  cp_tail_link_multicell :
  cover property (@(posedge clk) disable iff (!rst_n) tail_write && multicell_last[s_ltw_cell])
    rp_cover_pkg::hit("cp_tail_link_multicell");

  cp_link_write_read_bank :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_ltw_valid && s_lrd_valid && s_ltw_cell[BANK_W-1:0] == s_lrd_cell[BANK_W-1:0])
    rp_cover_pkg::hit("cp_link_write_read_bank");

  cp_link_read_refused :
  cover property (@(posedge clk) disable iff (!rst_n) s_lrd_valid && !s_lrd_ready)
    rp_cover_pkg::hit("cp_link_read_refused");

  // ==========================================================================
  // Reference counts
  // ==========================================================================
  logic              decrement_before;
  logic [CELL_W-1:0] decrement_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decrement_before <= 1'b0;
    end else begin
      decrement_before <= decrement;
      decrement_id     <= s_rdec_id;
    end
  end

  cp_decrement_same_packet :
  cover property (@(posedge clk) disable iff (!rst_n)
      decrement && decrement_before && s_rdec_id == decrement_id)
    rp_cover_pkg::hit("cp_decrement_same_packet");

  cp_descriptor_meets_decrement :
  cover property (@(posedge clk) disable iff (!rst_n) s_dsc_valid && s_dsc_ready && decrement)
    rp_cover_pkg::hit("cp_descriptor_meets_decrement");

endmodule

bind rp_bufmgr rp_bufmgr_cover #(
    .NUM_PORTS      (NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT),
    .CLASS_GROUPS   (CLASS_GROUPS),
    .NUM_CELLS      (NUM_CELLS),
    .COPY_ENTRIES   (COPY_ENTRIES)
) u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_dec_valid    (s_dec_valid),
    .s_dec_drop     (s_dec_drop),
    .m_grant_valid  (m_grant_valid),
    .m_grant_ready  (m_grant_ready),
    .m_grant_cell   (m_grant_cell),
    .m_grant_drop   (m_grant_drop),
    .m_pkt_valid    (m_pkt_valid),
    .m_pkt_ready    (m_pkt_ready),
    .m_pkt_id       (m_pkt_id),
    .m_pkt_last     (m_pkt_last),
    .s_dsc_valid    (s_dsc_valid),
    .s_dsc_ready    (s_dsc_ready),
    .s_ltw_valid    (s_ltw_valid),
    .s_ltw_ready    (s_ltw_ready),
    .s_ltw_cell     (s_ltw_cell),
    .s_lrd_valid    (s_lrd_valid),
    .s_lrd_ready    (s_lrd_ready),
    .s_lrd_cell     (s_lrd_cell),
    .cfree_valid    (cfree_valid),
    .cfree_cell     (cfree_cell),
    .s_rdec_valid   (s_rdec_valid),
    .s_rdec_ready   (s_rdec_ready),
    .s_rdec_id      (s_rdec_id),
    .stat_free_cells(stat_free_cells)
);
