// ============================================================================
// rp_bufmgr_desc.v : multicast descriptors and reference counts
// ============================================================================
`include "rp_tm_defs.vh"

module rp_bufmgr_desc #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    clk,
    rst_n,
    s_dsc_valid,
    s_dsc_ready,
    s_dsc_id,
    s_dsc_count,
    s_dsc_len,
    s_dsc_port,
    s_dsc_pg,
    s_rdec_valid,
    s_rdec_ready,
    s_rdec_id,
    s_wdec_valid,
    s_wdec_ready,
    s_wdec_id,
    m_dead_valid,
    m_dead_ready,
    m_dead_id,
    m_dead_len,
    m_dead_port,
    m_dead_pg,
    wb_used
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

  // descriptor writes
  input wire s_dsc_valid;
  output wire s_dsc_ready;
  input wire [CELL_W-1:0] s_dsc_id;
  input wire [REFCNT_W-1:0] s_dsc_count;
  input wire [`RP_LEN_W-1:0] s_dsc_len;
  input wire [PORT_W-1:0] s_dsc_port;
  input wire [`RP_PG_W-1:0] s_dsc_pg;

  // decrements from the egress side
  input wire s_rdec_valid;
  output wire s_rdec_ready;
  input wire [CELL_W-1:0] s_rdec_id;

  // decrements from the release walker
  input wire s_wdec_valid;
  output wire s_wdec_ready;
  input wire [CELL_W-1:0] s_wdec_id;

  // packets whose count reached zero
  output wire m_dead_valid;
  input wire m_dead_ready;
  output wire [CELL_W-1:0] m_dead_id;
  output wire [`RP_LEN_W-1:0] m_dead_len;
  output wire [PORT_W-1:0] m_dead_port;
  output wire [`RP_PG_W-1:0] m_dead_pg;

  // status
  output wire [2:0] wb_used;

  // ==========================================================================
  // Parameters
  // ==========================================================================
  localparam BANKS = 8;
  localparam BANK_W = 3;
  localparam BANK_DEPTH = NUM_CELLS / BANKS;
  localparam INDEX_W = CELL_W - BANK_W;
  localparam INFO_W = `RP_LEN_W + PORT_W + `RP_PG_W;
  localparam DESC_W = REFCNT_W + INFO_W;
  localparam WB_DEPTH = 7;
  localparam WB_CNT_W = 3;
  localparam DEAD_DEPTH = 4;
  localparam DEAD_CNT_W = $clog2(DEAD_DEPTH + 1);

  localparam [REFCNT_W-1:0] LAST_REF = 1;
  localparam [WB_CNT_W-1:0] WB_SLOTS = WB_DEPTH;
  localparam [DEAD_CNT_W-1:0] DEAD_SLOTS = DEAD_DEPTH;

  // ==========================================================================
  // Pipeline and buffer state
  // ==========================================================================
  reg                      s1_valid_reg;
  reg     [    CELL_W-1:0] s1_id_reg;
  reg                      s1_hit_reg;
  reg     [    DESC_W-1:0] s1_data_reg;

  reg                      s2_valid_reg;
  reg     [    CELL_W-1:0] s2_id_reg;
  reg     [    DESC_W-1:0] s2_data_reg;
  reg                      s2_zero_reg;

  reg     [  WB_DEPTH-1:0] wb_valid_reg;
  reg     [    CELL_W-1:0] wb_id_reg    [0:WB_DEPTH-1];
  reg     [    DESC_W-1:0] wb_data_reg  [0:WB_DEPTH-1];

  reg                      rr_reg;

  wire    [DEAD_CNT_W-1:0] dead_count;

  // ==========================================================================
  // Admission to the pipeline
  // ==========================================================================
  // Every decrement in flight holds a buffer slot and a dead-FIFO slot, and
  // one more slot is kept for a descriptor write. The write-back, the
  // hand-off and the descriptor write then never stall, so s_dsc_ready is
  // held high.
  reg     [  WB_CNT_W-1:0] wb_count;
  integer                  count_slot;
  always @(*) begin
    wb_count = {WB_CNT_W{1'b0}};
    for (count_slot = 0; count_slot < WB_DEPTH; count_slot = count_slot + 1) begin
      wb_count = wb_count + {{(WB_CNT_W - 1) {1'b0}}, wb_valid_reg[count_slot]};
    end
  end

  wire [WB_CNT_W-1:0] in_flight = {{(WB_CNT_W - 1) {1'b0}}, s1_valid_reg}
                                + {{(WB_CNT_W - 1) {1'b0}}, s2_valid_reg};
  wire [WB_CNT_W-1:0] wb_free = WB_SLOTS - wb_count;
  wire wb_room = (wb_free >= in_flight + 3'd3);
  wire [DEAD_CNT_W-1:0] dead_ahead = dead_count + in_flight;

  // The last dead-FIFO slot is kept for the walker, whose own decrements
  // would otherwise wait on a FIFO that only the walker drains.
  wire walker_room = wb_room & (dead_ahead < DEAD_SLOTS);
  wire egress_room = wb_room & (dead_ahead < DEAD_SLOTS - 1'b1);

  wire pick_walker = s_wdec_valid & (~s_rdec_valid | rr_reg);
  assign s_rdec_ready = egress_room & ~pick_walker;
  assign s_wdec_ready = walker_room & pick_walker;
  assign s_dsc_ready  = 1'b1;

  wire s0_valid = (s_rdec_valid & s_rdec_ready) | (s_wdec_valid & s_wdec_ready);
  wire [CELL_W-1:0] s0_id = pick_walker ? s_wdec_id : s_rdec_id;
  wire [BANK_W-1:0] s0_bank = s0_id[BANK_W-1:0];

  always @(posedge clk)
    if (!rst_n) rr_reg <= 1'b0;
    else if (s0_valid & s_rdec_valid & s_wdec_valid) rr_reg <= ~rr_reg;

  // ==========================================================================
  // Stage 0: bank read and forward capture
  // ==========================================================================
  reg                  wb_hit;
  reg     [DESC_W-1:0] wb_hit_data;
  integer              hit_slot;
  always @(*) begin
    wb_hit      = 1'b0;
    wb_hit_data = {DESC_W{1'b0}};
    for (hit_slot = 0; hit_slot < WB_DEPTH; hit_slot = hit_slot + 1) begin
      if (wb_valid_reg[hit_slot] & (wb_id_reg[hit_slot] == s0_id)) begin
        wb_hit      = 1'b1;
        wb_hit_data = wb_data_reg[hit_slot];
      end
    end
  end

  // The decrement in stage 2 enters the buffer only at the end of this cycle.
  wire s2_match0 = s2_valid_reg & ~s2_zero_reg & (s2_id_reg == s0_id);

  always @(posedge clk)
    if (!rst_n) s1_valid_reg <= 1'b0;
    else if (s0_valid | s1_valid_reg) s1_valid_reg <= s0_valid;

  always @(posedge clk)
    if (s0_valid) begin
      s1_id_reg   <= s0_id;
      s1_hit_reg  <= s2_match0 | wb_hit;
      s1_data_reg <= s2_match0 ? s2_data_reg : wb_hit_data;
    end

  // ==========================================================================
  // Stage 1: decrement
  // ==========================================================================
  wire [DESC_W-1:0] bank_rdata[0:BANKS-1];

  wire s2_match1 = s2_valid_reg & (s2_id_reg == s1_id_reg);
  wire [DESC_W-1:0] s1_word = s2_match1 ? s2_data_reg :
                              s1_hit_reg ? s1_data_reg : bank_rdata[s1_id_reg[BANK_W-1:0]];
  wire [REFCNT_W-1:0] s1_count = s1_word[DESC_W-1:INFO_W];
  wire [DESC_W-1:0] s1_result = {s1_count - 1'b1, s1_word[INFO_W-1:0]};

  always @(posedge clk)
    if (!rst_n) s2_valid_reg <= 1'b0;
    else if (s1_valid_reg | s2_valid_reg) s2_valid_reg <= s1_valid_reg;

  always @(posedge clk)
    if (s1_valid_reg) begin
      s2_id_reg   <= s1_id_reg;
      s2_data_reg <= s1_result;
      s2_zero_reg <= (s1_count == LAST_REF);
    end

  // ==========================================================================
  // Stage 2: write-back or hand-off
  // ==========================================================================
  wire wb_put = s2_valid_reg & ~s2_zero_reg;
  wire dead_put = s2_valid_reg & s2_zero_reg;
  wire dsc_put = s_dsc_valid;
  wire [DESC_W-1:0] dsc_data = {s_dsc_count, s_dsc_len, s_dsc_port, s_dsc_pg};

  wire dead_in_ready;
  wire [CELL_W+INFO_W-1:0] dead_out;

  rp_fifo #(
      .WIDTH(CELL_W + INFO_W),
      .DEPTH(DEAD_DEPTH)
  ) u_dead_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(dead_put),
      .s_ready(dead_in_ready),
      .s_data ({s2_id_reg, s2_data_reg[INFO_W-1:0]}),
      .m_valid(m_dead_valid),
      .m_ready(m_dead_ready),
      .m_data (dead_out),
      .count  (dead_count)
  );

  assign {m_dead_id, m_dead_len, m_dead_port, m_dead_pg} = dead_out;

  // verilator lint_off UNUSEDSIGNAL
  // Room is reserved at stage 0, so the FIFO always takes a hand-off.
  wire                   unused_dead_ready = dead_in_ready;
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Write buffer
  // ==========================================================================
  // A write to a buffered address overwrites its slot. Descriptor writes take
  // the lowest free slot and write-backs the highest.
  reg     [WB_DEPTH-1:0] dsc_match;
  reg     [WB_DEPTH-1:0] put_match;
  reg     [WB_DEPTH-1:0] low_free;
  reg     [WB_DEPTH-1:0] high_free;
  integer                fill_slot;
  always @(*) begin
    low_free  = {WB_DEPTH{1'b0}};
    high_free = {WB_DEPTH{1'b0}};
    for (fill_slot = 0; fill_slot < WB_DEPTH; fill_slot = fill_slot + 1) begin
      dsc_match[fill_slot] = wb_valid_reg[fill_slot] & (wb_id_reg[fill_slot] == s_dsc_id);
      put_match[fill_slot] = wb_valid_reg[fill_slot] & (wb_id_reg[fill_slot] == s2_id_reg);
    end
    for (fill_slot = WB_DEPTH - 1; fill_slot >= 0; fill_slot = fill_slot - 1) begin
      if (!wb_valid_reg[fill_slot]) low_free = 1 << fill_slot;
    end
    for (fill_slot = 0; fill_slot < WB_DEPTH; fill_slot = fill_slot + 1) begin
      if (!wb_valid_reg[fill_slot]) high_free = 1 << fill_slot;
    end
  end

  wire    [WB_DEPTH-1:0] dsc_slot = (|dsc_match) ? dsc_match : low_free;
  wire    [WB_DEPTH-1:0] put_slot = (|put_match) ? put_match : high_free;

  // Only the lowest valid slot of a bank drains, and never into the bank that
  // stage 0 reads. That slot is found from the buffer registers alone, so the
  // read only decides whether it goes this cycle.
  reg     [WB_DEPTH-1:0] first_of_bank;
  integer                drain_slot;
  integer                lower_slot;
  always @(*) begin
    for (drain_slot = 0; drain_slot < WB_DEPTH; drain_slot = drain_slot + 1) begin
      first_of_bank[drain_slot] = wb_valid_reg[drain_slot];
      for (lower_slot = 0; lower_slot < drain_slot; lower_slot = lower_slot + 1) begin
        if (wb_valid_reg[lower_slot] &
            (wb_id_reg[lower_slot][BANK_W-1:0] == wb_id_reg[drain_slot][BANK_W-1:0]))
          first_of_bank[drain_slot] = 1'b0;
      end
    end
  end

  reg     [WB_DEPTH-1:0] drain;
  integer                read_slot;
  always @(*) begin
    for (read_slot = 0; read_slot < WB_DEPTH; read_slot = read_slot + 1) begin
      drain[read_slot] = first_of_bank[read_slot] &
                         ~(s0_valid & (wb_id_reg[read_slot][BANK_W-1:0] == s0_bank));
    end
  end

  genvar s, b;
  generate
    for (s = 0; s < WB_DEPTH; s = s + 1) begin : g_slot
      wire set_dsc = dsc_put & dsc_slot[s];
      wire set_put = wb_put & put_slot[s];

      always @(posedge clk)
        if (!rst_n) wb_valid_reg[s] <= 1'b0;
        else if (set_dsc | set_put | drain[s]) wb_valid_reg[s] <= set_dsc | set_put;

      always @(posedge clk)
        if (set_dsc | set_put) begin
          wb_id_reg[s]   <= set_dsc ? s_dsc_id : s2_id_reg;
          wb_data_reg[s] <= set_dsc ? dsc_data : s2_data_reg;
        end
    end

    // ========================================================================
    // Banks
    // ========================================================================
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK = b;

      wire                  read_here = s0_valid & (s0_bank == BANK);

      reg                   write_want;
      reg     [INDEX_W-1:0] write_index;
      reg     [ DESC_W-1:0] write_data;
      integer               slot;
      always @(*) begin
        write_want  = 1'b0;
        write_index = {INDEX_W{1'b0}};
        write_data  = {DESC_W{1'b0}};
        for (slot = WB_DEPTH - 1; slot >= 0; slot = slot - 1) begin
          if (first_of_bank[slot] & (wb_id_reg[slot][BANK_W-1:0] == BANK)) begin
            write_want  = 1'b1;
            write_index = wb_id_reg[slot][CELL_W-1:BANK_W];
            write_data  = wb_data_reg[slot];
          end
        end
      end

      wire write_here = write_want & ~read_here;

      rp_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(DESC_W)
      ) u_ram (
          .clk  (clk),
          .ce   (read_here | write_here),
          .we   (write_here),
          .addr (read_here ? s0_id[CELL_W-1:BANK_W] : write_index),
          .wdata(write_data),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  assign wb_used = wb_count;

endmodule
