// ============================================================================
// rp_deq.v : packet contexts, cell walk, credits and m_deq
// ============================================================================
`include "rp_tm_defs.vh"

module rp_deq #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    clk,
    rst_n,
    ps_valid,
    ps_queue,
    ps_qd,
    ps_need_succ,
    ha_valid,
    ha_queue,
    ha_qd,
    m_lrd_valid,
    m_lrd_ready,
    m_lrd_cell,
    m_lrd_rsp_valid,
    m_lrd_rsp_data,
    m_crd_valid,
    m_crd_ready,
    m_crd_copy,
    m_crd_rsp_valid,
    m_crd_rsp_id,
    m_crd_rsp_qd,
    cfree_valid,
    cfree_cell,
    cpfree_valid,
    cpfree_copy,
    m_rdec_valid,
    m_rdec_ready,
    m_rdec_id,
    ird_valid,
    ird_port,
    ird_pg,
    ird_cells,
    m_deq_valid,
    m_deq_ready,
    m_deq_cell,
    m_deq_port,
    m_deq_queue,
    m_deq_first,
    m_deq_last,
    m_deq_bytes,
    m_deq_mark,
    credit_return,
    port_ctx_one,
    port_ctx_two,
    port_credit,
    evt_credit_overflow
);

  // The shared width header defines more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // packet start
  input wire ps_valid;
  input wire [GQ_W-1:0] ps_queue;
  input wire [QD_W-1:0] ps_qd;
  input wire ps_need_succ;

  // head advance
  output wire ha_valid;
  output wire [GQ_W-1:0] ha_queue;
  output wire [QD_W-1:0] ha_qd;

  // link read
  output wire m_lrd_valid;
  input wire m_lrd_ready;
  output wire [CELL_W-1:0] m_lrd_cell;
  input wire m_lrd_rsp_valid;
  input wire [LINK_W-1:0] m_lrd_rsp_data;

  // copy read
  output wire m_crd_valid;
  input wire m_crd_ready;
  output wire [COPY_W-1:0] m_crd_copy;
  input wire m_crd_rsp_valid;
  input wire [CELL_W-1:0] m_crd_rsp_id;
  input wire [QD_W-1:0] m_crd_rsp_qd;

  // cell free, copy free, count decrement
  output wire cfree_valid;
  output wire [CELL_W-1:0] cfree_cell;
  output wire cpfree_valid;
  output wire [COPY_W-1:0] cpfree_copy;
  output wire m_rdec_valid;
  input wire m_rdec_ready;
  output wire [CELL_W-1:0] m_rdec_id;

  // ingress release
  output wire ird_valid;
  output wire [PORT_W-1:0] ird_port;
  output wire [`RP_PG_W-1:0] ird_pg;
  output wire [`RP_NCELL_W-1:0] ird_cells;

  // cell dequeue
  output wire m_deq_valid;
  input wire m_deq_ready;
  output wire [CELL_W-1:0] m_deq_cell;
  output wire [PORT_W-1:0] m_deq_port;
  output wire [QID_W-1:0] m_deq_queue;
  output wire m_deq_first;
  output wire m_deq_last;
  output wire [`RP_BYTES_W-1:0] m_deq_bytes;
  output wire m_deq_mark;

  // credits and port status
  input wire [NUM_PORTS-1:0] credit_return;
  output wire [NUM_PORTS-1:0] port_ctx_one;
  output wire [NUM_PORTS-1:0] port_ctx_two;
  output wire [NUM_PORTS-1:0] port_credit;
  output wire [NUM_PORTS-1:0] evt_credit_overflow;

  // ==========================================================================
  // Local parameters
  // ==========================================================================
  localparam NUM_CTX = 2 * NUM_PORTS;
  localparam CTX_W = $clog2(NUM_CTX);
  localparam NCELL_W = `RP_NCELL_W;
  localparam BYTES_W = `RP_BYTES_W;
  localparam PG_W = `RP_PG_W;
  localparam CREDIT_W = `RP_CREDIT_W;
  localparam [CREDIT_W-1:0] CREDIT_MAX = `RP_CREDITS_PER_PORT;

  // Count decrements wait here after their copy's last cell has left.
  // Entries are reserved when the cell is picked, so a push always finds room.
  localparam RDEC_DEPTH = 4;
  localparam RDEC_CNT_W = $clog2(RDEC_DEPTH + 1);
  localparam [RDEC_CNT_W-1:0] RDEC_FULL = RDEC_DEPTH;
  localparam [RDEC_CNT_W-1:0] RDEC_ROOM = 2;

  // Cell word carried from the pick to m_deq: the m_deq fields, then what the
  // frees and releases need after the handshake.
  localparam CAND_W = CELL_W + QID_W + 1 + 1 + BYTES_W + 1 + 1 + PORT_W + PG_W + NCELL_W +
      CELL_W + COPY_W;
  localparam OUT_W = PORT_W + CAND_W;

  // ==========================================================================
  // Packet start decode
  // ==========================================================================
  wire [NUM_PORTS-1:0] ps_hit;
  wire [       GQ_W:0] ps_queue_ext = {1'b0, ps_queue};

  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_ps
      localparam integer LOW_INT = p * QUEUES_PER_PORT;
      localparam integer HIGH_INT = (p + 1) * QUEUES_PER_PORT;
      localparam [GQ_W:0] LOW = LOW_INT[GQ_W:0];
      localparam [GQ_W:0] HIGH = HIGH_INT[GQ_W:0];

      if (p == 0) begin : g_first
        assign ps_hit[p] = ps_valid & (ps_queue_ext < HIGH);
      end else begin : g_other
        assign ps_hit[p] = ps_valid & (ps_queue_ext >= LOW) & (ps_queue_ext < HIGH);
      end
    end
  endgenerate

  // ==========================================================================
  // Ports
  // ==========================================================================
  wire [         NUM_CTX-1:0] rd_request;
  wire [         NUM_CTX-1:0] rd_copy;
  wire [  NUM_CTX*CELL_W-1:0] rd_addr;
  wire [         NUM_CTX-1:0] rd_succ;
  wire [    NUM_CTX*GQ_W-1:0] rd_queue;
  wire [         NUM_CTX-1:0] rd_load;
  wire [         NUM_CTX-1:0] rd_grant;
  wire [         NUM_CTX-1:0] rsp_walk;
  wire                        rsp_copy;
  wire [          CELL_W-1:0] rsp_cell;

  wire [       NUM_PORTS-1:0] pick;
  wire [       NUM_PORTS-1:0] cand_ready;
  wire [       NUM_PORTS-1:0] cand_last;
  wire [       NUM_PORTS-1:0] cand_copy_last;
  wire [NUM_PORTS*CAND_W-1:0] cand_word;

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      wire [ CELL_W-1:0] head_cell;
      wire [  QID_W-1:0] queue;
      wire               first;
      wire [BYTES_W-1:0] bytes;
      wire               mark;
      wire               copy;
      wire [ PORT_W-1:0] ingress_port;
      wire [   PG_W-1:0] pg;
      wire [NCELL_W-1:0] ncells;
      wire [ CELL_W-1:0] packet_id;
      wire [ COPY_W-1:0] copy_index;

      rp_deq_port #(
          .NUM_PORTS      (NUM_PORTS),
          .QUEUES_PER_PORT(QUEUES_PER_PORT),
          .CLASS_GROUPS   (CLASS_GROUPS),
          .NUM_CELLS      (NUM_CELLS),
          .COPY_ENTRIES   (COPY_ENTRIES),
          .PORT           (p)
      ) u_port (
          .clk              (clk),
          .rst_n            (rst_n),
          .ps_hit           (ps_hit[p]),
          .ps_qd            (ps_qd),
          .ps_queue         (ps_queue),
          .ps_need_succ     (ps_need_succ),
          .rd_request       (rd_request[2*p+:2]),
          .rd_copy          (rd_copy[2*p+:2]),
          .rd_addr          (rd_addr[2*p*CELL_W+:2*CELL_W]),
          .rd_succ          (rd_succ[2*p+:2]),
          .rd_queue         (rd_queue[2*p*GQ_W+:2*GQ_W]),
          .rd_load          (rd_load[2*p+:2]),
          .rd_grant         (rd_grant[2*p+:2]),
          .rsp_walk         (rsp_walk[2*p+:2]),
          .rsp_copy         (rsp_copy),
          .rsp_cell         (rsp_cell),
          .pick             (pick[p]),
          .cand_ready       (cand_ready[p]),
          .cand_cell        (head_cell),
          .cand_queue       (queue),
          .cand_first       (first),
          .cand_last        (cand_last[p]),
          .cand_bytes       (bytes),
          .cand_mark        (mark),
          .cand_copy        (copy),
          .cand_ingress_port(ingress_port),
          .cand_pg          (pg),
          .cand_ncells      (ncells),
          .cand_packet_id   (packet_id),
          .cand_copy_index  (copy_index),
          .ctx_one          (port_ctx_one[p]),
          .ctx_two          (port_ctx_two[p])
      );

      assign cand_copy_last[p] = copy & cand_last[p];
      assign cand_word[p*CAND_W+:CAND_W] = {
        head_cell,
        queue,
        first,
        cand_last[p],
        bytes,
        mark,
        copy,
        ingress_port,
        pg,
        ncells,
        packet_id,
        copy_index
      };
    end
  endgenerate

  // ==========================================================================
  // Read arbitration
  // ==========================================================================
  // One request register serves link and copy reads, so at most one read is
  // granted per cycle and responses never meet on the head advance.
  reg  [NUM_CTX-1:0] rd_elig_reg;
  reg  [NUM_CTX-1:0] rd_last_reg;
  wire               rd_elig_en = |(rd_request ^ rd_elig_reg);

  always @(posedge clk)
    if (!rst_n) rd_elig_reg <= {NUM_CTX{1'b0}};
    else if (rd_elig_en) rd_elig_reg <= rd_request;

  // The winner's eligibility is still set in the next cycle, so it is masked
  // for that cycle.
  wire [NUM_CTX-1:0] rd_arb_req = rd_elig_reg & ~rd_last_reg;
  wire               rd_win_valid;
  wire [NUM_CTX-1:0] rd_win;
  wire [  CTX_W-1:0] rd_win_index;

  wire               req_valid;
  wire               req_copy;
  wire               req_succ;
  wire [  CTX_W-1:0] req_ctx;
  wire [ CELL_W-1:0] req_addr;
  wire [   GQ_W-1:0] req_queue;
  wire               req_load_ready;

  wire               req_ready = req_copy ? m_crd_ready : m_lrd_ready;
  wire               req_grant = req_valid & req_ready;
  wire               rd_load_fire = rd_win_valid & req_load_ready;

  rp_deq_arb #(
      .N    (NUM_CTX),
      .IDX_W(CTX_W)
  ) u_rd_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rd_arb_req),
      .advance    (rd_load_fire),
      .grant_valid(rd_win_valid),
      .grant      (rd_win),
      .grant_index(rd_win_index)
  );

  wire rd_last_en = rd_load_fire | (|rd_last_reg);

  always @(posedge clk)
    if (!rst_n) rd_last_reg <= {NUM_CTX{1'b0}};
    else if (rd_last_en) rd_last_reg <= rd_load_fire ? rd_win : {NUM_CTX{1'b0}};

  assign rd_load = rd_win & {NUM_CTX{rd_load_fire}};

  // Winner fields
  // Each bit is one wide OR over the contexts, which synthesis builds as a
  // balanced tree. A running OR in a loop stays a chain of NUM_CTX gates.
  wire [NUM_CTX-1:0] addr_column                    [0:CELL_W-1];
  wire [NUM_CTX-1:0] queue_column                   [  0:GQ_W-1];
  wire [ CELL_W-1:0] win_addr;
  wire [   GQ_W-1:0] win_queue;
  wire               win_copy = |(rd_win & rd_copy);
  wire               win_succ = |(rd_win & rd_succ);

  genvar c, j;
  generate
    for (c = 0; c < NUM_CTX; c = c + 1) begin : g_column
      for (j = 0; j < CELL_W; j = j + 1) begin : g_addr
        assign addr_column[j][c] = rd_addr[c*CELL_W+j];
      end
      for (j = 0; j < GQ_W; j = j + 1) begin : g_queue
        assign queue_column[j][c] = rd_queue[c*GQ_W+j];
      end
    end

    for (j = 0; j < CELL_W; j = j + 1) begin : g_win_addr
      assign win_addr[j] = |(rd_win & addr_column[j]);
    end

    for (j = 0; j < GQ_W; j = j + 1) begin : g_win_queue
      assign win_queue[j] = |(rd_win & queue_column[j]);
    end
  endgenerate

  // ==========================================================================
  // Read request
  // ==========================================================================
  // The winner goes through a register slice with a registered ready, so the
  // link and copy ready inputs only reach the slice and not the arbiter. The
  // skid entry holds one more read while the output one is refused.
  localparam REQ_W = 2 + CTX_W + CELL_W + GQ_W;

  rp_reg_slice #(
      .WIDTH(REQ_W)
  ) u_req (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rd_win_valid),
      .s_ready(req_load_ready),
      .s_data ({win_copy, win_succ, rd_win_index, win_addr, win_queue}),
      .m_valid(req_valid),
      .m_ready(req_ready),
      .m_data ({req_copy, req_succ, req_ctx, req_addr, req_queue})
  );

  assign m_lrd_valid = req_valid & ~req_copy;
  assign m_lrd_cell  = req_addr;
  assign m_crd_valid = req_valid & req_copy;
  assign m_crd_copy  = req_addr[COPY_W-1:0];

  generate
    for (p = 0; p < NUM_CTX; p = p + 1) begin : g_grant
      localparam [CTX_W-1:0] CTX = p;

      assign rd_grant[p] = req_grant & (req_ctx == CTX);
    end
  endgenerate

  // ==========================================================================
  // Response tags
  // ==========================================================================
  // Each granted read leaves a tag that lines up with its response two cycles
  // later.
  reg              tag1_valid_reg;
  reg              tag1_copy_reg;
  reg              tag1_succ_reg;
  reg  [CTX_W-1:0] tag1_ctx_reg;
  reg  [ GQ_W-1:0] tag1_queue_reg;
  reg              tag2_valid_reg;
  reg              tag2_copy_reg;
  reg              tag2_succ_reg;
  reg  [CTX_W-1:0] tag2_ctx_reg;
  reg  [ GQ_W-1:0] tag2_queue_reg;

  wire             tag1_en = req_grant | tag1_valid_reg;
  wire             tag2_en = tag1_valid_reg | tag2_valid_reg;

  always @(posedge clk)
    if (!rst_n) tag1_valid_reg <= 1'b0;
    else if (tag1_en) tag1_valid_reg <= req_grant;

  always @(posedge clk)
    if (req_grant) begin
      tag1_copy_reg  <= req_copy;
      tag1_succ_reg  <= req_succ;
      tag1_ctx_reg   <= req_ctx;
      tag1_queue_reg <= req_queue;
    end

  always @(posedge clk)
    if (!rst_n) tag2_valid_reg <= 1'b0;
    else if (tag2_en) tag2_valid_reg <= tag1_valid_reg;

  always @(posedge clk)
    if (tag1_valid_reg) begin
      tag2_copy_reg  <= tag1_copy_reg;
      tag2_succ_reg  <= tag1_succ_reg;
      tag2_ctx_reg   <= tag1_ctx_reg;
      tag2_queue_reg <= tag1_queue_reg;
    end

  // ==========================================================================
  // Response routing
  // ==========================================================================
  wire rsp_take = tag2_valid_reg & (tag2_copy_reg ? m_crd_rsp_valid : m_lrd_rsp_valid);
  wire rsp_to_walk = rsp_take & (tag2_copy_reg | ~tag2_succ_reg);

  assign rsp_copy = tag2_copy_reg;
  assign rsp_cell = tag2_copy_reg ? m_crd_rsp_id : m_lrd_rsp_data[CELL_W-1:0];

  generate
    for (p = 0; p < NUM_CTX; p = p + 1) begin : g_rsp
      localparam [CTX_W-1:0] CTX = p;

      assign rsp_walk[p] = rsp_to_walk & (tag2_ctx_reg == CTX);
    end
  endgenerate

  // ==========================================================================
  // Head advance
  // ==========================================================================
  reg             ha_valid_reg;
  reg  [GQ_W-1:0] ha_queue_reg;
  reg  [QD_W-1:0] ha_qd_reg;

  wire            ha_fire = rsp_take & tag2_succ_reg;
  wire            ha_valid_en = ha_fire | ha_valid_reg;

  always @(posedge clk)
    if (!rst_n) ha_valid_reg <= 1'b0;
    else if (ha_valid_en) ha_valid_reg <= ha_fire;

  always @(posedge clk)
    if (ha_fire) begin
      ha_queue_reg <= tag2_queue_reg;
      ha_qd_reg    <= tag2_copy_reg ? m_crd_rsp_qd : m_lrd_rsp_data[QD_W-1:0];
    end

  assign ha_valid = ha_valid_reg;
  assign ha_queue = ha_queue_reg;
  assign ha_qd    = ha_qd_reg;

  // ==========================================================================
  // Credits
  // ==========================================================================
  reg  [NUM_PORTS*CREDIT_W-1:0] credit_count;
  reg  [         NUM_PORTS-1:0] port_credit_reg;
  reg  [         NUM_PORTS-1:0] overflow_reg;
  wire [         NUM_PORTS-1:0] credit_nonzero;

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_credit
      wire [CREDIT_W-1:0] count = credit_count[p*CREDIT_W+:CREDIT_W];
      wire                full = (count == CREDIT_MAX);
      wire                add = credit_return[p] & ~full;
      wire                overflow = credit_return[p] & full;
      wire                count_en = add ^ pick[p];
      wire [CREDIT_W-1:0] count_next = pick[p] ? count - 1'b1 : count + 1'b1;
      wire                overflow_en = overflow | overflow_reg[p];

      always @(posedge clk)
        if (!rst_n) credit_count[p*CREDIT_W+:CREDIT_W] <= CREDIT_MAX;
        else if (count_en) credit_count[p*CREDIT_W+:CREDIT_W] <= count_next;

      always @(posedge clk)
        if (!rst_n) port_credit_reg[p] <= 1'b1;
        else if (count_en) port_credit_reg[p] <= (count_next != {CREDIT_W{1'b0}});

      always @(posedge clk)
        if (!rst_n) overflow_reg[p] <= 1'b0;
        else if (overflow_en) overflow_reg[p] <= overflow;

      assign credit_nonzero[p] = port_credit_reg[p];
    end
  endgenerate

  assign port_credit         = port_credit_reg;
  assign evt_credit_overflow = overflow_reg;

  // ==========================================================================
  // Send arbitration
  // ==========================================================================
  reg [RDEC_CNT_W-1:0] rdec_avail_reg;
  wire rdec_room = (rdec_avail_reg >= RDEC_ROOM);

  wire [ NUM_PORTS-1:0] send_request = cand_ready & credit_nonzero &
      ~(cand_copy_last & {NUM_PORTS{~rdec_room}});
  reg [NUM_PORTS-1:0] send_elig_reg;
  reg [NUM_PORTS-1:0] send_last_reg;
  wire send_elig_en = |(send_request ^ send_elig_reg);

  always @(posedge clk)
    if (!rst_n) send_elig_reg <= {NUM_PORTS{1'b0}};
    else if (send_elig_en) send_elig_reg <= send_request;

  // A port picked in one cycle sits out the next, because its eligibility
  // bit does not yet show the pick. One cell per port every two cycles is
  // well above any port rate.
  wire                 out_ready;
  wire [NUM_PORTS-1:0] send_arb_req = send_elig_reg & ~send_last_reg & {NUM_PORTS{out_ready}};
  wire                 pick_valid;
  wire [   PORT_W-1:0] pick_port;

  rp_deq_arb #(
      .N    (NUM_PORTS),
      .IDX_W(PORT_W)
  ) u_send_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (send_arb_req),
      .advance    (pick_valid),
      .grant_valid(pick_valid),
      .grant      (pick),
      .grant_index(pick_port)
  );

  wire send_last_en = pick_valid | (|send_last_reg);

  always @(posedge clk)
    if (!rst_n) send_last_reg <= {NUM_PORTS{1'b0}};
    else if (send_last_en) send_last_reg <= pick;

  reg [CAND_W-1:0] pick_word;
  integer k;

  always @(*) begin
    pick_word = {CAND_W{1'b0}};
    for (k = 0; k < NUM_PORTS; k = k + 1)
    pick_word = pick_word | ({CAND_W{pick[k]}} & cand_word[k*CAND_W+:CAND_W]);
  end

  wire             pick_copy_last = |(pick & cand_copy_last);

  // ==========================================================================
  // Output register
  // ==========================================================================
  wire             out_valid;
  wire [OUT_W-1:0] out_word;

  rp_reg_slice #(
      .WIDTH(OUT_W)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(pick_valid),
      .s_ready(out_ready),
      .s_data ({pick_port, pick_word}),
      .m_valid(out_valid),
      .m_ready(m_deq_ready),
      .m_data (out_word)
  );

  wire               out_copy;
  wire [ PORT_W-1:0] out_ingress_port;
  wire [   PG_W-1:0] out_pg;
  wire [NCELL_W-1:0] out_ncells;
  wire [ CELL_W-1:0] out_packet_id;
  wire [ COPY_W-1:0] out_copy_index;

  assign {
    m_deq_port,
    m_deq_cell,
    m_deq_queue,
    m_deq_first,
    m_deq_last,
    m_deq_bytes,
    m_deq_mark,
    out_copy,
    out_ingress_port,
    out_pg,
    out_ncells,
    out_packet_id,
    out_copy_index
  } = out_word;

  assign m_deq_valid = out_valid;

  // ==========================================================================
  // Frees and releases
  // ==========================================================================
  // A unicast cell is freed in the cycle of its handshake, which follows its
  // granted link read.
  wire deq_fire = out_valid & m_deq_ready;
  wire packet_done = deq_fire & m_deq_last;

  assign cfree_valid = deq_fire & ~out_copy;
  assign cfree_cell  = m_deq_cell;

  reg                ird_valid_reg;
  reg  [ PORT_W-1:0] ird_port_reg;
  reg  [   PG_W-1:0] ird_pg_reg;
  reg  [NCELL_W-1:0] ird_cells_reg;
  wire               ird_fire = packet_done & ~out_copy;
  wire               ird_valid_en = ird_fire | ird_valid_reg;

  always @(posedge clk)
    if (!rst_n) ird_valid_reg <= 1'b0;
    else if (ird_valid_en) ird_valid_reg <= ird_fire;

  always @(posedge clk)
    if (ird_fire) begin
      ird_port_reg  <= out_ingress_port;
      ird_pg_reg    <= out_pg;
      ird_cells_reg <= out_ncells;
    end

  assign ird_valid = ird_valid_reg;
  assign ird_port  = ird_port_reg;
  assign ird_pg    = ird_pg_reg;
  assign ird_cells = ird_cells_reg;

  reg               cpfree_valid_reg;
  reg  [COPY_W-1:0] cpfree_copy_reg;
  wire              copy_done = packet_done & out_copy;
  wire              cpfree_valid_en = copy_done | cpfree_valid_reg;

  always @(posedge clk)
    if (!rst_n) cpfree_valid_reg <= 1'b0;
    else if (cpfree_valid_en) cpfree_valid_reg <= copy_done;

  always @(posedge clk) if (copy_done) cpfree_copy_reg <= out_copy_index;

  assign cpfree_valid = cpfree_valid_reg;
  assign cpfree_copy  = cpfree_copy_reg;

  // ==========================================================================
  // Count decrements
  // ==========================================================================
  // The bound checker reads the push ready. The FIFO count goes unused,
  // because rdec_avail_reg counts the unreserved entries instead.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  rdec_push_ready;
  wire [RDEC_CNT_W-1:0] rdec_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  rdec_fire = m_rdec_valid & m_rdec_ready;

  rp_fifo #(
      .WIDTH(CELL_W),
      .DEPTH(RDEC_DEPTH)
  ) u_rdec (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(copy_done),
      .s_ready(rdec_push_ready),
      .s_data (out_packet_id),
      .m_valid(m_rdec_valid),
      .m_ready(m_rdec_ready),
      .m_data (m_rdec_id),
      .count  (rdec_count)
  );

  wire rdec_avail_en = pick_copy_last ^ rdec_fire;
  wire [RDEC_CNT_W-1:0] rdec_avail_next = pick_copy_last ? rdec_avail_reg - 1'b1 :
      rdec_avail_reg + 1'b1;

  always @(posedge clk)
    if (!rst_n) rdec_avail_reg <= RDEC_FULL;
    else if (rdec_avail_en) rdec_avail_reg <= rdec_avail_next;

endmodule
