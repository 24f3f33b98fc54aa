// ============================================================================
// rp_mcast.v : copy pool, copy RAMs and queue appends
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

  // The shared width header defines more than this module uses.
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
  input wire m_dsc_ready;
  output wire [CELL_W-1:0] m_dsc_id;
  output wire [REFCNT_W-1:0] m_dsc_count;
  output wire [`RP_LEN_W-1:0] m_dsc_len;
  output wire [PORT_W-1:0] m_dsc_port;
  output wire [`RP_PG_W-1:0] m_dsc_pg;

  // copy link writes
  input wire s_ctw_valid;
  output wire s_ctw_ready;
  input wire [COPY_W-1:0] s_ctw_copy;
  input wire [QD_W-1:0] s_ctw_qd;

  // successor prefetch reads
  input wire s_cpf_valid;
  output wire s_cpf_ready;
  input wire [COPY_W-1:0] s_cpf_copy;
  output wire s_cpf_rsp_valid;
  output wire [QD_W-1:0] s_cpf_rsp_qd;

  // copy reads from the cell walk
  input wire s_crd_valid;
  output wire s_crd_ready;
  input wire [COPY_W-1:0] s_crd_copy;
  output wire s_crd_rsp_valid;
  output wire [CELL_W-1:0] s_crd_rsp_id;
  output wire [QD_W-1:0] s_crd_rsp_qd;

  // copy free from the cell walk
  input wire cpfree_valid;
  input wire [COPY_W-1:0] cpfree_copy;

  // copy reads from the release walker
  input wire s_wcr_valid;
  output wire s_wcr_ready;
  input wire [COPY_W-1:0] s_wcr_copy;
  output wire s_wcr_rsp_valid;
  output wire [CELL_W-1:0] s_wcr_rsp_id;
  output wire [QD_W-1:0] s_wcr_rsp_qd;

  // copy free from the release walker
  input wire wcfree_valid;
  input wire [COPY_W-1:0] wcfree_copy;

  // copy pool releases
  output wire [1:0] cprel_count;

  // ==========================================================================
  // Parameters
  // ==========================================================================
  // verilog_format: off
  localparam BANK_ENTRIES = COPY_ENTRIES / 2;
  localparam INDEX_W      = COPY_W - 1;
  localparam FREE_CNT_W   = INDEX_W + 1;
  // verilog_format: on

  localparam [GQ_W-1:0] QUEUE_STRIDE = QUEUES_PER_PORT[GQ_W-1:0];

  // ==========================================================================
  // Copy source
  // ==========================================================================
  // The first entry of a packet comes straight from the input, later copies
  // from the held packet, so k copies take exactly k cycles.
  reg                  held_valid_reg;
  reg  [NUM_PORTS-1:0] held_dest_reg;
  reg  [NUM_PORTS-1:0] held_mark_reg;
  reg  [   CELL_W-1:0] held_id_reg;
  reg  [`RP_LEN_W-1:0] held_len_reg;
  reg  [   PORT_W-1:0] held_port_reg;
  reg  [ `RP_PG_W-1:0] held_pg_reg;
  reg  [    QID_W-1:0] held_queue_reg;

  // Prefix ORs of the destination bits, to keep the first-destination and
  // multicast decodes shallow
  wire [NUM_PORTS-1:0] pkt_below;
  wire [NUM_PORTS-1:0] src_below;
  wire [NUM_PORTS-1:0] src_dest;

  genvar k;
  generate
    for (k = 0; k < NUM_PORTS; k = k + 1) begin : g_below
      if (k == 0) begin : g_none
        assign pkt_below[k] = 1'b0;
        assign src_below[k] = 1'b0;
      end else begin : g_some
        assign pkt_below[k] = |s_pkt_dest[k-1:0];
        assign src_below[k] = |src_dest[k-1:0];
      end
    end
  endgenerate

  wire in_multi = |(s_pkt_dest & pkt_below);

  wire src_valid = held_valid_reg | s_pkt_valid;
  wire src_copy = held_valid_reg | in_multi;
  assign src_dest = held_valid_reg ? held_dest_reg : s_pkt_dest;
  wire    [NUM_PORTS-1:0] src_mark = held_valid_reg ? held_mark_reg : s_pkt_mark;
  wire    [   CELL_W-1:0] src_id = held_valid_reg ? held_id_reg : s_pkt_id;
  wire    [`RP_LEN_W-1:0] src_len = held_valid_reg ? held_len_reg : s_pkt_len;
  wire    [   PORT_W-1:0] src_port = held_valid_reg ? held_port_reg : s_pkt_port;
  wire    [ `RP_PG_W-1:0] src_pg = held_valid_reg ? held_pg_reg : s_pkt_pg;
  wire    [    QID_W-1:0] src_queue = held_valid_reg ? held_queue_reg : s_pkt_queue;

  // Lowest destination first
  wire    [NUM_PORTS-1:0] dest_hot = src_dest & ~src_below;
  wire    [NUM_PORTS-1:0] dest_rest = src_dest & src_below;
  wire                    dest_mark = |(dest_hot & src_mark);

  reg     [   PORT_W-1:0] dest_port;
  integer                 i;
  always @(*) begin
    dest_port = {PORT_W{1'b0}};
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if (dest_hot[i]) dest_port = dest_port | i[PORT_W-1:0];
    end
  end

  wire [GQ_W-1:0] dest_port_wide = {{(GQ_W - PORT_W) {1'b0}}, dest_port};
  wire [GQ_W-1:0] queue_wide = {{(GQ_W - QID_W) {1'b0}}, src_queue};
  wire [GQ_W-1:0] dest_queue = dest_port_wide * QUEUE_STRIDE + queue_wide;

  // Reference count of a new multicast packet
  reg [REFCNT_W-1:0] dest_count;
  integer n;
  always @(*) begin
    dest_count = {REFCNT_W{1'b0}};
    for (n = 0; n < NUM_PORTS; n = n + 1) begin
      dest_count = dest_count + {{(REFCNT_W - 1) {1'b0}}, s_pkt_dest[n]};
    end
  end

  // ==========================================================================
  // Copy RAM arbitration
  // ==========================================================================
  // One entry read a cycle, walker and cell walk taking turns. A new copy
  // index comes from the bank that the read leaves free. When only the read
  // bank has free entries, the read and the new copy take turns for it.
  wire [1:0] bank_has;
  wire [INDEX_W-1:0] bank_index[0:1];
  wire ent_link_ready;

  reg wcr_turn_reg;
  reg alloc_turn_reg;
  reg alloc_pref_reg;

  wire ent_any = s_crd_valid | s_wcr_valid;
  wire ent_wcr = s_wcr_valid & (~s_crd_valid | wcr_turn_reg);
  wire [COPY_W-1:0] ent_copy = ent_wcr ? s_wcr_copy : s_crd_copy;
  wire ent_bank = ent_copy[0];

  // Any waiting packet counts as a new copy here, to keep the multicast
  // decode off the read path. A unicast packet can then cost the read one
  // turn while a bank is empty.
  wire bank_clash = src_valid & ent_any & bank_has[ent_bank] & ~bank_has[~ent_bank];
  wire ent_yield = bank_clash & alloc_turn_reg;
  wire ent_valid = ent_any & ~ent_yield;
  wire ent_go = ent_valid & ent_link_ready;

  assign s_crd_ready = ~ent_wcr & ~ent_yield & ent_link_ready;
  assign s_wcr_ready = ent_wcr & ~ent_yield & ent_link_ready;

  // The new copy avoids the requested bank even when the copy link RAM
  // refuses that read, to keep the link arbitration off this path.
  wire pref_bank = bank_has[alloc_pref_reg] ? alloc_pref_reg : ~alloc_pref_reg;
  wire alloc_bank = ent_valid ? ~ent_bank : pref_bank;
  wire alloc_ok = bank_has[alloc_bank];

  always @(posedge clk)
    if (!rst_n) wcr_turn_reg <= 1'b0;
    else if (ent_go & s_crd_valid & s_wcr_valid) wcr_turn_reg <= ~wcr_turn_reg;

  always @(posedge clk)
    if (!rst_n) alloc_turn_reg <= 1'b0;
    else if (bank_clash) alloc_turn_reg <= ~alloc_turn_reg;

  // ==========================================================================
  // Append stage
  // ==========================================================================
  // The append slice has a registered ready, so the queue manager's ready
  // never reaches the copy pool.
  reg dsc_valid_reg;
  wire app_free;

  wire dsc_busy = dsc_valid_reg & ~m_dsc_ready;
  wire             emit = src_valid & app_free & (~src_copy | alloc_ok) &
                   (held_valid_reg | ~in_multi | ~dsc_busy);
  wire alloc_fire = emit & src_copy;
  wire first_copy = emit & ~held_valid_reg & in_multi;
  wire held_last = ~(|dest_rest);

  assign s_pkt_ready = ~held_valid_reg & app_free & (~in_multi | (alloc_ok & ~dsc_busy));

  wire [COPY_W-1:0] new_copy = {bank_index[alloc_bank], alloc_bank};
  wire [  ID_W-1:0] new_copy_id = {{(ID_W - COPY_W) {1'b0}}, new_copy};
  wire [  ID_W-1:0] packet_id = {{(ID_W - CELL_W) {1'b0}}, src_id};
  wire [  ID_W-1:0] last_cell = {{(ID_W - CELL_W) {1'b0}}, s_pkt_last};

  reg  [  QD_W-1:0] emit_qd;
  always @(*) begin
    emit_qd                        = {QD_W{1'b0}};
    emit_qd[QD_MARK_BIT]           = dest_mark;
    emit_qd[QD_PG_LSB+:`RP_PG_W]   = src_pg;
    emit_qd[QD_PORT_LSB+:PORT_W]   = src_port;
    emit_qd[QD_LEN_LSB+:`RP_LEN_W] = src_len;
    emit_qd[QD_ID_LSB+:ID_W]       = src_copy ? new_copy_id : packet_id;
    emit_qd[QD_COPY_BIT]           = src_copy;
  end

  wire [ID_W-1:0] emit_tail = src_copy ? new_copy_id : last_cell;

  rp_reg_slice #(
      .WIDTH(GQ_W + QD_W + ID_W)
  ) u_app (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(emit),
      .s_ready(app_free),
      .s_data ({dest_queue, emit_qd, emit_tail}),
      .m_valid(m_app_valid),
      .m_ready(m_app_ready),
      .m_data ({m_app_queue, m_app_qd, m_app_tail})
  );

  // Held packet
  wire held_load = first_copy;
  wire held_step = emit & held_valid_reg;

  always @(posedge clk)
    if (!rst_n) held_valid_reg <= 1'b0;
    else if (held_load | held_step) held_valid_reg <= ~held_last;

  always @(posedge clk) if (held_load | held_step) held_dest_reg <= dest_rest;

  always @(posedge clk)
    if (held_load) begin
      held_mark_reg  <= s_pkt_mark;
      held_id_reg    <= s_pkt_id;
      held_len_reg   <= s_pkt_len;
      held_port_reg  <= s_pkt_port;
      held_pg_reg    <= s_pkt_pg;
      held_queue_reg <= s_pkt_queue;
    end

  always @(posedge clk)
    if (!rst_n) alloc_pref_reg <= 1'b0;
    else if (alloc_fire) alloc_pref_reg <= ~alloc_bank;

  // ==========================================================================
  // Descriptor write
  // ==========================================================================
  // Presented with the first copy. rp_bufmgr keeps a buffer slot for it and
  // holds its ready high.
  reg [CELL_W-1:0] dsc_id_reg;
  reg [REFCNT_W-1:0] dsc_count_reg;
  reg [`RP_LEN_W-1:0] dsc_len_reg;
  reg [PORT_W-1:0] dsc_port_reg;
  reg [`RP_PG_W-1:0] dsc_pg_reg;

  always @(posedge clk)
    if (!rst_n) dsc_valid_reg <= 1'b0;
    else if (first_copy | dsc_valid_reg) dsc_valid_reg <= first_copy | dsc_busy;

  always @(posedge clk)
    if (first_copy) begin
      dsc_id_reg    <= s_pkt_id;
      dsc_count_reg <= dest_count;
      dsc_len_reg   <= s_pkt_len;
      dsc_port_reg  <= s_pkt_port;
      dsc_pg_reg    <= s_pkt_pg;
    end

  assign m_dsc_valid = dsc_valid_reg;
  assign m_dsc_id    = dsc_id_reg;
  assign m_dsc_count = dsc_count_reg;
  assign m_dsc_len   = dsc_len_reg;
  assign m_dsc_port  = dsc_port_reg;
  assign m_dsc_pg    = dsc_pg_reg;

  // ==========================================================================
  // Free lists and copy RAM banks
  // ==========================================================================
  wire [CELL_W-1:0] bank_rdata[0:1];
  wire [FREE_CNT_W-1:0] bank_free[0:1];

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire take = alloc_fire & (alloc_bank == b);
      wire read = ent_go & (ent_bank == b);
      wire rel0 = cpfree_valid & (cpfree_copy[0] == b);
      wire rel1 = wcfree_valid & (wcfree_copy[0] == b);

      rp_mcast_free #(
          .ENTRIES(BANK_ENTRIES)
      ) u_free (
          .clk        (clk),
          .rst_n      (rst_n),
          .alloc_valid(bank_has[b]),
          .alloc_index(bank_index[b]),
          .alloc_take (take),
          .rel0_valid (rel0),
          .rel0_index (cpfree_copy[COPY_W-1:1]),
          .rel1_valid (rel1),
          .rel1_index (wcfree_copy[COPY_W-1:1]),
          .free_count (bank_free[b])
      );

      // A read and a new copy never meet in one bank, so the copy RAM needs
      // no write buffer.
      rp_ram_sp #(
          .DEPTH(BANK_ENTRIES),
          .WIDTH(CELL_W)
      ) u_copy_ram (
          .clk  (clk),
          .ce   (read | take),
          .we   (take),
          .addr (read ? ent_copy[COPY_W-1:1] : bank_index[b]),
          .wdata(src_id),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  // ==========================================================================
  // Copy link RAM
  // ==========================================================================
  wire            ent_rsp_valid;
  wire [QD_W-1:0] ent_rsp_qd;

  rp_mcast_link #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_link (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_wr_valid     (s_ctw_valid),
      .s_wr_ready     (s_ctw_ready),
      .s_wr_copy      (s_ctw_copy),
      .s_wr_qd        (s_ctw_qd),
      .s_ent_valid    (ent_valid),
      .s_ent_ready    (ent_link_ready),
      .s_ent_copy     (ent_copy),
      .s_ent_rsp_valid(ent_rsp_valid),
      .s_ent_rsp_qd   (ent_rsp_qd),
      .s_pf_valid     (s_cpf_valid),
      .s_pf_ready     (s_cpf_ready),
      .s_pf_copy      (s_cpf_copy),
      .s_pf_rsp_valid (s_cpf_rsp_valid),
      .s_pf_rsp_qd    (s_cpf_rsp_qd)
  );

  // ==========================================================================
  // Entry read responses
  // ==========================================================================
  reg              req_valid_reg;
  reg              req_wcr_reg;
  reg              req_bank_reg;
  reg              rsp_wcr_reg;
  reg [CELL_W-1:0] rsp_id_reg;

  always @(posedge clk)
    if (!rst_n) req_valid_reg <= 1'b0;
    else if (ent_go | req_valid_reg) req_valid_reg <= ent_go;

  always @(posedge clk)
    if (ent_go) begin
      req_wcr_reg  <= ent_wcr;
      req_bank_reg <= ent_bank;
    end

  always @(posedge clk)
    if (req_valid_reg) begin
      rsp_wcr_reg <= req_wcr_reg;
      rsp_id_reg  <= bank_rdata[req_bank_reg];
    end

  assign s_crd_rsp_valid = ent_rsp_valid & ~rsp_wcr_reg;
  assign s_crd_rsp_id    = rsp_id_reg;
  assign s_crd_rsp_qd    = ent_rsp_qd;
  assign s_wcr_rsp_valid = ent_rsp_valid & rsp_wcr_reg;
  assign s_wcr_rsp_id    = rsp_id_reg;
  assign s_wcr_rsp_qd    = ent_rsp_qd;

  // ==========================================================================
  // Copy pool releases
  // ==========================================================================
  reg  [1:0] cprel_count_reg;
  wire [1:0] cprel_next = {1'b0, cpfree_valid} + {1'b0, wcfree_valid};

  always @(posedge clk)
    if (!rst_n) cprel_count_reg <= 2'd0;
    else if ((|cprel_next) | (|cprel_count_reg)) cprel_count_reg <= cprel_next;

  assign cprel_count = cprel_count_reg;

  // verilator lint_off UNUSEDSIGNAL
  // Free counts are observed by the bound checker.
  wire [FREE_CNT_W:0] free_total = {1'b0, bank_free[0]} + {1'b0, bank_free[1]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
