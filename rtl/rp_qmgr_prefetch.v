// ============================================================================
// rp_qmgr_prefetch.v : successor prefetch arbiter and response tags
// ============================================================================
`include "rp_tm_defs.vh"

module rp_qmgr_prefetch #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    clk,
    rst_n,
    head_qd,
    pf_want,
    direct_load,
    direct_dec,
    direct_queue,
    direct_qd,
    m_lpf_valid,
    m_lpf_ready,
    m_lpf_cell,
    m_lpf_rsp_valid,
    m_lpf_rsp_data,
    m_cpf_valid,
    m_cpf_ready,
    m_cpf_copy,
    m_cpf_rsp_valid,
    m_cpf_rsp_qd,
    pf_present,
    pf_fire,
    pf_fire_dec,
    pf_hold_dec,
    rsp_dec,
    rsp_queue,
    rsp_qd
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
  input  wire                       clk;
  input  wire                       rst_n;

  // queue state
  input  wire [NUM_QUEUES*QD_W-1:0] head_qd;
  input  wire [NUM_QUEUES-1:0]      pf_want;

  // read of a new head, loaded directly
  input  wire                       direct_load;
  input  wire [NUM_QUEUES-1:0]      direct_dec;
  input  wire [GQ_W-1:0]            direct_queue;
  input  wire [QD_W-1:0]            direct_qd;

  // read channels
  output wire                       m_lpf_valid;
  input  wire                       m_lpf_ready;
  output wire [CELL_W-1:0]          m_lpf_cell;
  input  wire                       m_lpf_rsp_valid;
  input  wire [LINK_W-1:0]          m_lpf_rsp_data;
  output wire                       m_cpf_valid;
  input  wire                       m_cpf_ready;
  output wire [COPY_W-1:0]          m_cpf_copy;
  input  wire                       m_cpf_rsp_valid;
  input  wire [QD_W-1:0]            m_cpf_rsp_qd;

  // per-queue request and response
  output wire [NUM_QUEUES-1:0]      pf_present;
  output wire                       pf_fire;
  output wire [NUM_QUEUES-1:0]      pf_fire_dec;
  output wire [NUM_QUEUES-1:0]      pf_hold_dec;
  output wire [NUM_QUEUES-1:0]      rsp_dec;
  output wire [GQ_W-1:0]            rsp_queue;
  output wire [QD_W-1:0]            rsp_qd;
  // verilog_format: on

  localparam [NUM_QUEUES-1:0] QUEUE_ONE = {{(NUM_QUEUES - 1) {1'b0}}, 1'b1};
  localparam RSP_LAT = `RP_LINK_RD_LAT;

  // ==========================================================================
  // Arbiter
  // ==========================================================================
  // The arbiter loads its pick into the request register, and every request
  // is presented from there, so the link and copy link RAM ports of the other
  // units see no arbiter logic. The register takes a new pick in the cycle
  // its request is taken, which keeps one request per cycle.
  reg                      pf_hold_valid_reg;
  reg     [      GQ_W-1:0] pf_hold_queue_reg;
  reg     [      ID_W-1:0] pf_hold_addr_reg;
  reg                      pf_hold_copy_reg;
  reg     [NUM_QUEUES-1:0] pf_hold_dec_reg;

  wire                     pf_any = |pf_want;
  wire                     pf_free = ~pf_hold_valid_reg | pf_fire;
  wire                     pf_commit = pf_free & pf_any;

  // A new head whose address is known in the cycle it arrives has its read
  // loaded directly when the arbiter has none, so a queue picked back to
  // back loses no cycle to the register.
  wire                     pf_load = pf_free & (pf_any | direct_load);

  // The round robin mask moves only when a pick is committed, which waits
  // for the late fire strobe. To keep that strobe off the wide mask, the
  // next mask is loaded in every cycle with a request, and one flop per port
  // records a commit that changes the port's part of the mask. The old or
  // new part is chosen in the next cycle, by a select of few loads.
  reg     [NUM_QUEUES-1:0] pf_mask_reg;
  reg     [NUM_QUEUES-1:0] pf_mask_new_reg;
  reg     [ NUM_PORTS-1:0] pf_mask_take_reg;
  reg     [NUM_QUEUES-1:0] pf_mask;

  integer                  m;
  always @* begin
    for (m = 0; m < NUM_PORTS; m = m + 1) begin
      pf_mask[m*QUEUES_PER_PORT+:QUEUES_PER_PORT] = pf_mask_take_reg[m] ?
          pf_mask_new_reg[m*QUEUES_PER_PORT+:QUEUES_PER_PORT] :
          pf_mask_reg[m*QUEUES_PER_PORT+:QUEUES_PER_PORT];
    end
  end

  // round robin over the queues that want a read
  // The masked requests sit below the full set in one doubled vector, so
  // its first request is the pick. This leaves no select between two
  // lookups, which would fan out to every queue at the end of the prefix.
  wire [  NUM_QUEUES-1:0] pf_masked = pf_want & pf_mask;
  wire [2*NUM_QUEUES-1:0] pf_pair = {pf_want, pf_masked};
  wire [2*NUM_QUEUES-1:0] pf_pair_below = or_below_pair(pf_pair);
  wire [2*NUM_QUEUES-1:0] pf_pair_first = pf_pair & ~pf_pair_below;
  wire [  NUM_QUEUES-1:0] pf_pick;
  wire [        GQ_W-1:0] pf_pick_queue;

  assign pf_pick = pf_pair_first[NUM_QUEUES-1:0] | pf_pair_first[2*NUM_QUEUES-1:NUM_QUEUES];
  assign pf_pick_queue = encode(pf_pick);

  // The bits above the first request are the prefix already formed for it,
  // so the next mask needs no second pass over the pick. The lowest bit of
  // the upper half is set when any masked request is present.
  wire                  pf_use_masked = pf_pair_below[NUM_QUEUES];
  wire [NUM_QUEUES-1:0] pf_mask_next;

  assign pf_mask_next = pf_use_masked ? pf_pair_below[NUM_QUEUES-1:0] :
      pf_pair_below[2*NUM_QUEUES-1:NUM_QUEUES];

  reg     [NUM_PORTS-1:0] pf_mask_change;

  integer                 c;
  always @* begin
    for (c = 0; c < NUM_PORTS; c = c + 1) begin
      pf_mask_change[c] = |(pf_mask_next[c*QUEUES_PER_PORT+:QUEUES_PER_PORT] ^
          pf_mask[c*QUEUES_PER_PORT+:QUEUES_PER_PORT]);
    end
  end

  reg     [ID_W-1:0] pf_pick_addr;
  reg                pf_pick_copy;

  integer            f;
  always @* begin
    pf_pick_addr = {ID_W{1'b0}};
    pf_pick_copy = 1'b0;
    for (f = 0; f < NUM_QUEUES; f = f + 1) begin
      pf_pick_addr = pf_pick_addr | (head_qd[f*QD_W+QD_ID_LSB+:ID_W] & {ID_W{pf_pick[f]}});
      pf_pick_copy = pf_pick_copy | (head_qd[f*QD_W+QD_COPY_BIT] & pf_pick[f]);
    end
  end

  // ==========================================================================
  // Request
  // ==========================================================================
  wire [GQ_W-1:0] pf_out_queue = pf_hold_queue_reg;
  wire            pf_out_copy = pf_hold_copy_reg;

  assign m_lpf_valid = rst_n & pf_hold_valid_reg & ~pf_hold_copy_reg;
  assign m_lpf_cell = pf_hold_addr_reg[CELL_W-1:0];
  assign m_cpf_valid = rst_n & pf_hold_valid_reg & pf_hold_copy_reg;
  assign m_cpf_copy = pf_hold_addr_reg[COPY_W-1:0];

  assign pf_fire = (m_lpf_valid & m_lpf_ready) | (m_cpf_valid & m_cpf_ready);

  assign pf_hold_dec = pf_hold_dec_reg;
  // A queue counts as presented from the cycle its pick loads the register,
  // so a pop in that cycle drops the response as it does for a held one.
  assign pf_present = pf_hold_dec | (pf_pick & {NUM_QUEUES{pf_commit}});
  assign pf_fire_dec = pf_hold_dec & {NUM_QUEUES{pf_fire}};

  always @(posedge clk)
    if (!rst_n) pf_hold_valid_reg <= 1'b0;
    else if (pf_free) pf_hold_valid_reg <= pf_any | direct_load;

  // The held queue is also kept one-hot, which keeps a decode off the
  // request masks of every queue.
  always @(posedge clk)
    if (!rst_n) pf_hold_dec_reg <= {NUM_QUEUES{1'b0}};
    else if (pf_free)
      pf_hold_dec_reg <= pf_any ? pf_pick : (direct_dec & {NUM_QUEUES{direct_load}});

  always @(posedge clk)
    if (pf_load) begin
      pf_hold_queue_reg <= pf_any ? pf_pick_queue : direct_queue;
      pf_hold_addr_reg  <= pf_any ? pf_pick_addr : direct_qd[QD_ID_LSB+:ID_W];
      pf_hold_copy_reg  <= pf_any ? pf_pick_copy : direct_qd[QD_COPY_BIT];
    end

  // round robin mask
  always @(posedge clk)
    if (!rst_n) pf_mask_new_reg <= {NUM_QUEUES{1'b0}};
    else if (pf_any) pf_mask_new_reg <= pf_mask_next;

  always @(posedge clk)
    if (!rst_n) pf_mask_take_reg <= {NUM_PORTS{1'b0}};
    else if (pf_commit | (|pf_mask_take_reg))
      pf_mask_take_reg <= pf_mask_change & {NUM_PORTS{pf_commit}};

  always @(posedge clk)
    if (!rst_n) pf_mask_reg <= {NUM_QUEUES{1'b0}};
    else if (|pf_mask_take_reg) pf_mask_reg <= pf_mask;

  // ==========================================================================
  // Response tags
  // ==========================================================================
  // Responses return in order a fixed time after the request handshake, so a
  // shift register of queue tags names the queue of each response.
  reg [     RSP_LAT-1:0] rsp_tag_valid_reg;
  reg [RSP_LAT*GQ_W-1:0] rsp_tag_queue_reg;
  reg [     RSP_LAT-1:0] rsp_tag_copy_reg;

  always @(posedge clk)
    if (!rst_n) rsp_tag_valid_reg <= {RSP_LAT{1'b0}};
    else if (pf_fire | (|rsp_tag_valid_reg))
      rsp_tag_valid_reg <= {rsp_tag_valid_reg[RSP_LAT-2:0], pf_fire};

  // Each stage loads only behind a valid tag, so the fire strobe, which is
  // late, enables the first stage alone. Tags of empty stages are stale.
  always @(posedge clk)
    if (pf_fire) begin
      rsp_tag_queue_reg[GQ_W-1:0] <= pf_out_queue;
      rsp_tag_copy_reg[0]         <= pf_out_copy;
    end

  genvar stage;
  generate
    for (stage = 1; stage < RSP_LAT; stage = stage + 1) begin : g_rsp_stage
      always @(posedge clk)
        if (rsp_tag_valid_reg[stage-1]) begin
          rsp_tag_queue_reg[stage*GQ_W+:GQ_W] <= rsp_tag_queue_reg[(stage-1)*GQ_W+:GQ_W];
          rsp_tag_copy_reg[stage]             <= rsp_tag_copy_reg[stage-1];
        end
    end
  endgenerate

  wire rsp_copy = rsp_tag_copy_reg[RSP_LAT-1];
  wire rsp_valid = rsp_tag_valid_reg[RSP_LAT-1] & (rsp_copy ? m_cpf_rsp_valid : m_lpf_rsp_valid);
  assign rsp_queue = rsp_tag_queue_reg[(RSP_LAT-1)*GQ_W+:GQ_W];

  assign rsp_qd = rsp_copy ? m_cpf_rsp_qd : m_lpf_rsp_data;
  assign rsp_dec = (QUEUE_ONE << rsp_queue) & {NUM_QUEUES{rsp_valid}};

endmodule
