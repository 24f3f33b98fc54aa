// ============================================================================
// rp_mcast.v : completed packets to queue appends
// ============================================================================
`include "rp_tm_defs.vh"

module rp_mcast #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    clk,
    rst_n,
    s_pkt_valid,
    s_pkt_ready,
    s_pkt_id,
    s_pkt_last,
    s_pkt_len,
    s_pkt_port,
    s_pkt_pg,
    s_pkt_dest,
    s_pkt_mark,
    s_pkt_queue,
    m_app_valid,
    m_app_ready,
    m_app_queue,
    m_app_qd,
    m_app_tail,
    m_dsc_valid,
    m_dsc_ready,
    m_dsc_id,
    m_dsc_count,
    m_dsc_len,
    m_dsc_port,
    m_dsc_pg,
    s_ctw_valid,
    s_ctw_ready,
    s_ctw_copy,
    s_ctw_qd,
    s_cpf_valid,
    s_cpf_ready,
    s_cpf_copy,
    s_cpf_rsp_valid,
    s_cpf_rsp_qd,
    s_crd_valid,
    s_crd_ready,
    s_crd_copy,
    s_crd_rsp_valid,
    s_crd_rsp_id,
    s_crd_rsp_qd,
    cpfree_valid,
    cpfree_copy,
    s_wcr_valid,
    s_wcr_ready,
    s_wcr_copy,
    s_wcr_rsp_valid,
    s_wcr_rsp_id,
    s_wcr_rsp_qd,
    wcfree_valid,
    wcfree_copy,
    cprel_count
);

  // Shared width table, not every entry is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // completed packets
  input wire s_pkt_valid;
  output wire s_pkt_ready;
  input wire [CELL_W-1:0] s_pkt_id;
  input wire [CELL_W-1:0] s_pkt_last;
  input wire [`RP_LEN_W-1:0] s_pkt_len;
  input wire [PORT_W-1:0] s_pkt_port;
  input wire [`RP_PG_W-1:0] s_pkt_pg;
  input wire [NUM_PORTS-1:0] s_pkt_dest;
  input wire [NUM_PORTS-1:0] s_pkt_mark;
  input wire [QID_W-1:0] s_pkt_queue;

  // appends
  output wire m_app_valid;
  input wire m_app_ready;
  output wire [GQ_W-1:0] m_app_queue;
  output wire [QD_W-1:0] m_app_qd;
  output wire [ID_W-1:0] m_app_tail;

  // descriptor writes
  output wire m_dsc_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire m_dsc_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [CELL_W-1:0] m_dsc_id;
  output wire [REFCNT_W-1:0] m_dsc_count;
  output wire [`RP_LEN_W-1:0] m_dsc_len;
  output wire [PORT_W-1:0] m_dsc_port;
  output wire [`RP_PG_W-1:0] m_dsc_pg;

  // Copy channels stay idle because no copy entry is ever created.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire s_ctw_valid;
  output wire s_ctw_ready;
  input wire [COPY_W-1:0] s_ctw_copy;
  input wire [QD_W-1:0] s_ctw_qd;

  input wire s_cpf_valid;
  output wire s_cpf_ready;
  input wire [COPY_W-1:0] s_cpf_copy;
  output wire s_cpf_rsp_valid;
  output wire [QD_W-1:0] s_cpf_rsp_qd;

  input wire s_crd_valid;
  output wire s_crd_ready;
  input wire [COPY_W-1:0] s_crd_copy;
  output wire s_crd_rsp_valid;
  output wire [CELL_W-1:0] s_crd_rsp_id;
  output wire [QD_W-1:0] s_crd_rsp_qd;

  input wire cpfree_valid;
  input wire [COPY_W-1:0] cpfree_copy;

  input wire s_wcr_valid;
  output wire s_wcr_ready;
  input wire [COPY_W-1:0] s_wcr_copy;
  output wire s_wcr_rsp_valid;
  output wire [CELL_W-1:0] s_wcr_rsp_id;
  output wire [QD_W-1:0] s_wcr_rsp_qd;

  input wire wcfree_valid;
  input wire [COPY_W-1:0] wcfree_copy;
  /* verilator lint_on UNUSEDSIGNAL */

  // copy pool releases
  output wire [1:0] cprel_count;

  // ==========================================================================
  // Destination decode
  // ==========================================================================
  localparam [GQ_W-1:0] QUEUE_STRIDE = QUEUES_PER_PORT[GQ_W-1:0];

  reg     [PORT_W-1:0] dest_port;
  reg     [  GQ_W-1:0] dest_port_wide;
  reg     [  GQ_W-1:0] queue_wide;
  reg     [  QD_W-1:0] unicast_qd;
  reg     [  ID_W-1:0] unicast_tail;
  wire                 dest_single;
  wire                 mark_bit;
  integer              i;

  assign dest_single = (|s_pkt_dest) & ~(|(s_pkt_dest & (s_pkt_dest - 1'b1)));
  assign mark_bit    = |(s_pkt_dest & s_pkt_mark);

  always @(*) begin
    dest_port = {PORT_W{1'b0}};
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if (s_pkt_dest[i]) dest_port = dest_port | i[PORT_W-1:0];
    end
  end

  always @(*) begin
    dest_port_wide             = {GQ_W{1'b0}};
    dest_port_wide[PORT_W-1:0] = dest_port;
    queue_wide                 = {GQ_W{1'b0}};
    queue_wide[QID_W-1:0]      = s_pkt_queue;
  end

  always @(*) begin
    unicast_qd                        = {QD_W{1'b0}};
    unicast_qd[QD_MARK_BIT]           = mark_bit;
    unicast_qd[QD_PG_LSB+:`RP_PG_W]   = s_pkt_pg;
    unicast_qd[QD_PORT_LSB+:PORT_W]   = s_pkt_port;
    unicast_qd[QD_LEN_LSB+:`RP_LEN_W] = s_pkt_len;
    unicast_qd[QD_ID_LSB+:CELL_W]     = s_pkt_id;
    unicast_qd[QD_COPY_BIT]           = 1'b0;
    unicast_tail                      = {ID_W{1'b0}};
    unicast_tail[CELL_W-1:0]          = s_pkt_last;
  end

  // ==========================================================================
  // Append stage
  // ==========================================================================
  reg             app_valid_reg;
  reg  [GQ_W-1:0] app_queue_reg;
  reg  [QD_W-1:0] app_qd_reg;
  reg  [ID_W-1:0] app_tail_reg;
  wire            app_free;
  wire            app_load;
  wire            app_valid_en;
  wire            app_valid_next;
  wire [GQ_W-1:0] app_queue_next;

  // A packet with more than one destination is held at the input, because
  // copies are not created in this version. The checker flags it.
  assign app_free       = ~app_valid_reg | m_app_ready;
  assign s_pkt_ready    = dest_single & app_free;
  assign app_load       = s_pkt_valid & s_pkt_ready;
  assign app_valid_en   = app_free;
  assign app_valid_next = app_load;
  assign app_queue_next = dest_port_wide * QUEUE_STRIDE + queue_wide;

  always @(posedge clk) begin
    if (!rst_n) app_valid_reg <= 1'b0;
    else if (app_valid_en) app_valid_reg <= app_valid_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      app_queue_reg <= {GQ_W{1'b0}};
      app_qd_reg    <= {QD_W{1'b0}};
      app_tail_reg  <= {ID_W{1'b0}};
    end else if (app_load) begin
      app_queue_reg <= app_queue_next;
      app_qd_reg    <= unicast_qd;
      app_tail_reg  <= unicast_tail;
    end
  end

  assign m_app_valid     = app_valid_reg;
  assign m_app_queue     = app_queue_reg;
  assign m_app_qd        = app_qd_reg;
  assign m_app_tail      = app_tail_reg;

  // ==========================================================================
  // Idle copy channels
  // ==========================================================================
  // Read channels refuse requests so that none waits for a response that
  // would never come.
  assign m_dsc_valid     = 1'b0;
  assign m_dsc_id        = {CELL_W{1'b0}};
  assign m_dsc_count     = {REFCNT_W{1'b0}};
  assign m_dsc_len       = {`RP_LEN_W{1'b0}};
  assign m_dsc_port      = {PORT_W{1'b0}};
  assign m_dsc_pg        = {`RP_PG_W{1'b0}};

  assign s_ctw_ready     = 1'b0;
  assign s_cpf_ready     = 1'b0;
  assign s_cpf_rsp_valid = 1'b0;
  assign s_cpf_rsp_qd    = {QD_W{1'b0}};
  assign s_crd_ready     = 1'b0;
  assign s_crd_rsp_valid = 1'b0;
  assign s_crd_rsp_id    = {CELL_W{1'b0}};
  assign s_crd_rsp_qd    = {QD_W{1'b0}};
  assign s_wcr_ready     = 1'b0;
  assign s_wcr_rsp_valid = 1'b0;
  assign s_wcr_rsp_id    = {CELL_W{1'b0}};
  assign s_wcr_rsp_qd    = {QD_W{1'b0}};
  assign cprel_count     = 2'd0;

endmodule
