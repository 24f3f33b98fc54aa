// ============================================================================
// rp_bufmgr.v : buffer manager
// ============================================================================
`include "rp_tm_defs.vh"

module rp_bufmgr #(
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
    m_pkt_queue,
    s_dsc_valid,
    s_dsc_ready,
    s_dsc_id,
    s_dsc_count,
    s_dsc_len,
    s_dsc_port,
    s_dsc_pg,
    s_ltw_valid,
    s_ltw_ready,
    s_ltw_cell,
    s_ltw_qd,
    s_lpf_valid,
    s_lpf_ready,
    s_lpf_cell,
    s_lpf_rsp_valid,
    s_lpf_rsp_data,
    s_lrd_valid,
    s_lrd_ready,
    s_lrd_cell,
    s_lrd_rsp_valid,
    s_lrd_rsp_data,
    cfree_valid,
    cfree_cell,
    s_rdec_valid,
    s_rdec_ready,
    s_rdec_id,
    s_det_valid,
    s_det_ready,
    s_det_qd,
    s_det_count,
    m_wcr_valid,
    m_wcr_ready,
    m_wcr_copy,
    m_wcr_rsp_valid,
    m_wcr_rsp_id,
    m_wcr_rsp_qd,
    wcfree_valid,
    wcfree_copy,
    irw_valid,
    irw_port,
    irw_pg,
    irw_cells,
    stat_free_cells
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

  // admission decisions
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

  // multicast descriptor writes
  input wire s_dsc_valid;
  output wire s_dsc_ready;
  input wire [CELL_W-1:0] s_dsc_id;
  input wire [REFCNT_W-1:0] s_dsc_count;
  input wire [`RP_LEN_W-1:0] s_dsc_len;
  input wire [PORT_W-1:0] s_dsc_port;
  input wire [`RP_PG_W-1:0] s_dsc_pg;

  // tail link writes
  input wire s_ltw_valid;
  output wire s_ltw_ready;
  input wire [CELL_W-1:0] s_ltw_cell;
  input wire [QD_W-1:0] s_ltw_qd;

  // successor prefetch reads
  input wire s_lpf_valid;
  output wire s_lpf_ready;
  input wire [CELL_W-1:0] s_lpf_cell;
  output wire s_lpf_rsp_valid;
  output wire [LINK_W-1:0] s_lpf_rsp_data;

  // cell walk reads
  input wire s_lrd_valid;
  output wire s_lrd_ready;
  input wire [CELL_W-1:0] s_lrd_cell;
  output wire s_lrd_rsp_valid;
  output wire [LINK_W-1:0] s_lrd_rsp_data;

  // cell free
  input wire cfree_valid;
  input wire [CELL_W-1:0] cfree_cell;

  // reference count decrements
  input wire s_rdec_valid;
  output wire s_rdec_ready;
  input wire [CELL_W-1:0] s_rdec_id;

  // detached lists
  input wire s_det_valid;
  output wire s_det_ready;
  input wire [QD_W-1:0] s_det_qd;
  input wire [CNT_W-1:0] s_det_count;

  // walker copy reads and copy release
  output wire m_wcr_valid;
  input wire m_wcr_ready;
  output wire [COPY_W-1:0] m_wcr_copy;
  input wire m_wcr_rsp_valid;
  input wire [CELL_W-1:0] m_wcr_rsp_id;
  input wire [QD_W-1:0] m_wcr_rsp_qd;
  output wire wcfree_valid;
  output wire [COPY_W-1:0] wcfree_copy;

  // ingress release
  output wire irw_valid;
  output wire [PORT_W-1:0] irw_port;
  output wire [`RP_PG_W-1:0] irw_pg;
  output wire [`RP_NCELL_W-1:0] irw_cells;

  // status
  output wire [CNT_W-1:0] stat_free_cells;

  localparam DEC_W = 1 + `RP_NCELL_W + `RP_LEN_W + PORT_W + `RP_PG_W + 2 * NUM_PORTS + QID_W;

  // ==========================================================================
  // Internal channels
  // ==========================================================================
  wire                   dec_valid;
  wire                   dec_ready;
  wire [      DEC_W-1:0] dec_data;
  wire                   dec_drop;
  wire [`RP_NCELL_W-1:0] dec_ncells;
  wire [  `RP_LEN_W-1:0] dec_len;
  wire [     PORT_W-1:0] dec_port;
  wire [   `RP_PG_W-1:0] dec_pg;
  wire [  NUM_PORTS-1:0] dec_dest;
  wire [  NUM_PORTS-1:0] dec_mark;
  wire [      QID_W-1:0] dec_queue;

  wire                   alloc_valid;
  wire [     CELL_W-1:0] alloc_cell;
  wire                   alloc_take;

  wire                   lw_valid;
  wire                   lw_ready;
  wire [     CELL_W-1:0] lw_cell;
  wire [     CELL_W-1:0] lw_next;

  wire                   wlk_valid;
  wire                   wlk_ready;
  wire [     CELL_W-1:0] wlk_cell;
  wire                   wlk_rsp_valid;
  wire [     LINK_W-1:0] wlk_rsp_data;

  wire                   wfree_valid;
  wire [     CELL_W-1:0] wfree_cell;

  wire                   wdec_valid;
  wire                   wdec_ready;
  wire [     CELL_W-1:0] wdec_id;

  wire                   dead_valid;
  wire                   dead_ready;
  wire [     CELL_W-1:0] dead_id;
  wire [  `RP_LEN_W-1:0] dead_len;
  wire [     PORT_W-1:0] dead_port;
  wire [   `RP_PG_W-1:0] dead_pg;

  // verilator lint_off UNUSEDSIGNAL
  // Buffer fill levels are observed by the bound checker.
  wire [            2:0] link_wb_used;
  wire [            2:0] desc_wb_used;
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Decision slice
  // ==========================================================================
  rp_reg_slice #(
      .WIDTH(DEC_W)
  ) u_dec_slice (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_dec_valid),
      .s_ready(s_dec_ready),
      .s_data({
        s_dec_drop,
        s_dec_ncells,
        s_dec_len,
        s_dec_port,
        s_dec_pg,
        s_dec_dest,
        s_dec_mark,
        s_dec_queue
      }),
      .m_valid(dec_valid),
      .m_ready(dec_ready),
      .m_data(dec_data)
  );

  assign {dec_drop, dec_ncells, dec_len, dec_port, dec_pg, dec_dest, dec_mark, dec_queue} =
      dec_data;

  // ==========================================================================
  // Grant sequencer
  // ==========================================================================
  rp_bufmgr_grant #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_grant (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_dec_valid  (dec_valid),
      .s_dec_ready  (dec_ready),
      .s_dec_drop   (dec_drop),
      .s_dec_ncells (dec_ncells),
      .s_dec_len    (dec_len),
      .s_dec_port   (dec_port),
      .s_dec_pg     (dec_pg),
      .s_dec_dest   (dec_dest),
      .s_dec_mark   (dec_mark),
      .s_dec_queue  (dec_queue),
      .alloc_valid  (alloc_valid),
      .alloc_cell   (alloc_cell),
      .alloc_take   (alloc_take),
      .lw_valid     (lw_valid),
      .lw_ready     (lw_ready),
      .lw_cell      (lw_cell),
      .lw_next      (lw_next),
      .m_grant_valid(m_grant_valid),
      .m_grant_ready(m_grant_ready),
      .m_grant_cell (m_grant_cell),
      .m_grant_first(m_grant_first),
      .m_grant_last (m_grant_last),
      .m_grant_drop (m_grant_drop),
      .m_pkt_valid  (m_pkt_valid),
      .m_pkt_ready  (m_pkt_ready),
      .m_pkt_id     (m_pkt_id),
      .m_pkt_last   (m_pkt_last),
      .m_pkt_len    (m_pkt_len),
      .m_pkt_port   (m_pkt_port),
      .m_pkt_pg     (m_pkt_pg),
      .m_pkt_dest   (m_pkt_dest),
      .m_pkt_mark   (m_pkt_mark),
      .m_pkt_queue  (m_pkt_queue)
  );

  // ==========================================================================
  // Free list
  // ==========================================================================
  rp_bufmgr_freelist #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_freelist (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid),
      .alloc_cell (alloc_cell),
      .alloc_take (alloc_take),
      .rel0_valid (cfree_valid),
      .rel0_cell  (cfree_cell),
      .rel1_valid (wfree_valid),
      .rel1_cell  (wfree_cell),
      .free_count (stat_free_cells)
  );

  // ==========================================================================
  // Link RAM
  // ==========================================================================
  rp_bufmgr_link #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_link (
      .clk            (clk),
      .rst_n          (rst_n),
      .lw_valid       (lw_valid),
      .lw_ready       (lw_ready),
      .lw_cell        (lw_cell),
      .lw_next        (lw_next),
      .s_ltw_valid    (s_ltw_valid),
      .s_ltw_ready    (s_ltw_ready),
      .s_ltw_cell     (s_ltw_cell),
      .s_ltw_qd       (s_ltw_qd),
      .s_lrd_valid    (s_lrd_valid),
      .s_lrd_ready    (s_lrd_ready),
      .s_lrd_cell     (s_lrd_cell),
      .s_lrd_rsp_valid(s_lrd_rsp_valid),
      .s_lrd_rsp_data (s_lrd_rsp_data),
      .s_lpf_valid    (s_lpf_valid),
      .s_lpf_ready    (s_lpf_ready),
      .s_lpf_cell     (s_lpf_cell),
      .s_lpf_rsp_valid(s_lpf_rsp_valid),
      .s_lpf_rsp_data (s_lpf_rsp_data),
      .s_wlk_valid    (wlk_valid),
      .s_wlk_ready    (wlk_ready),
      .s_wlk_cell     (wlk_cell),
      .s_wlk_rsp_valid(wlk_rsp_valid),
      .s_wlk_rsp_data (wlk_rsp_data),
      .wb_used        (link_wb_used)
  );

  // ==========================================================================
  // Release walker
  // ==========================================================================
  rp_bufmgr_walker #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_walker (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_det_valid    (s_det_valid),
      .s_det_ready    (s_det_ready),
      .s_det_qd       (s_det_qd),
      .s_det_count    (s_det_count),
      .s_dead_valid   (dead_valid),
      .s_dead_ready   (dead_ready),
      .s_dead_id      (dead_id),
      .s_dead_len     (dead_len),
      .s_dead_port    (dead_port),
      .s_dead_pg      (dead_pg),
      .m_rd_valid     (wlk_valid),
      .m_rd_ready     (wlk_ready),
      .m_rd_cell      (wlk_cell),
      .m_rd_rsp_valid (wlk_rsp_valid),
      .m_rd_rsp_data  (wlk_rsp_data),
      .free_valid     (wfree_valid),
      .free_cell      (wfree_cell),
      .m_wcr_valid    (m_wcr_valid),
      .m_wcr_ready    (m_wcr_ready),
      .m_wcr_copy     (m_wcr_copy),
      .m_wcr_rsp_valid(m_wcr_rsp_valid),
      .m_wcr_rsp_id   (m_wcr_rsp_id),
      .m_wcr_rsp_qd   (m_wcr_rsp_qd),
      .wcfree_valid   (wcfree_valid),
      .wcfree_copy    (wcfree_copy),
      .m_dec_valid    (wdec_valid),
      .m_dec_ready    (wdec_ready),
      .m_dec_id       (wdec_id),
      .irw_valid      (irw_valid),
      .irw_port       (irw_port),
      .irw_pg         (irw_pg),
      .irw_cells      (irw_cells)
  );

  // ==========================================================================
  // Descriptor RAM
  // ==========================================================================
  rp_bufmgr_desc #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_desc (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_dsc_valid (s_dsc_valid),
      .s_dsc_ready (s_dsc_ready),
      .s_dsc_id    (s_dsc_id),
      .s_dsc_count (s_dsc_count),
      .s_dsc_len   (s_dsc_len),
      .s_dsc_port  (s_dsc_port),
      .s_dsc_pg    (s_dsc_pg),
      .s_rdec_valid(s_rdec_valid),
      .s_rdec_ready(s_rdec_ready),
      .s_rdec_id   (s_rdec_id),
      .s_wdec_valid(wdec_valid),
      .s_wdec_ready(wdec_ready),
      .s_wdec_id   (wdec_id),
      .m_dead_valid(dead_valid),
      .m_dead_ready(dead_ready),
      .m_dead_id   (dead_id),
      .m_dead_len  (dead_len),
      .m_dead_port (dead_port),
      .m_dead_pg   (dead_pg),
      .wb_used     (desc_wb_used)
  );

endmodule
