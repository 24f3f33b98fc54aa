// ============================================================================
// rp_mcast_link.v : copy link RAM with its write buffer
// ============================================================================
`include "rp_tm_defs.vh"

module rp_mcast_link #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    clk,
    rst_n,
    s_wr_valid,
    s_wr_ready,
    s_wr_copy,
    s_wr_qd,
    s_ent_valid,
    s_ent_ready,
    s_ent_copy,
    s_ent_rsp_valid,
    s_ent_rsp_qd,
    s_pf_valid,
    s_pf_ready,
    s_pf_copy,
    s_pf_rsp_valid,
    s_pf_rsp_qd
);

  // verilator lint_off UNUSEDPARAM
  // The shared width header defines more than one module uses.
  `include "rp_tm_params.vh"
  // verilator lint_on UNUSEDPARAM

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // copy link writes
  input wire s_wr_valid;
  output wire s_wr_ready;
  input wire [COPY_W-1:0] s_wr_copy;
  input wire [QD_W-1:0] s_wr_qd;

  // entry reads (copy read or walker copy read)
  input wire s_ent_valid;
  output wire s_ent_ready;
  input wire [COPY_W-1:0] s_ent_copy;
  output wire s_ent_rsp_valid;
  output wire [QD_W-1:0] s_ent_rsp_qd;

  // successor prefetch reads
  input wire s_pf_valid;
  output wire s_pf_ready;
  input wire [COPY_W-1:0] s_pf_copy;
  output wire s_pf_rsp_valid;
  output wire [QD_W-1:0] s_pf_rsp_qd;


  // ==========================================================================
  // Parameters
  // ==========================================================================
  // verilog_format: off
  localparam BANKS      = 4;
  localparam BANK_W     = 2;
  localparam BANK_DEPTH = COPY_ENTRIES / BANKS;
  localparam INDEX_W    = COPY_W - BANK_W;
  localparam WB_DEPTH   = 4;
  // verilog_format: on

  // ==========================================================================
  // Write buffer state
  // ==========================================================================
  reg  [WB_DEPTH-1:0] wb_valid_reg;
  reg  [  COPY_W-1:0] wb_copy_reg             [0:WB_DEPTH-1];
  reg  [    QD_W-1:0] wb_data_reg             [0:WB_DEPTH-1];

  wire [  BANK_W-1:0] wb_bank                 [0:WB_DEPTH-1];
  wire [WB_DEPTH-1:0] wb_free = ~wb_valid_reg;
  wire                wb_full = &wb_valid_reg;

  assign s_wr_ready = 1'b1;

  // ==========================================================================
  // Read arbitration
  // ==========================================================================
  // A full buffer drains slot 0 into its bank and refuses a read there. Two
  // reads of one bank take turns.
  reg               pf_turn_reg;

  wire [BANK_W-1:0] ent_bank = s_ent_copy[BANK_W-1:0];
  wire [BANK_W-1:0] pf_bank = s_pf_copy[BANK_W-1:0];
  wire [BANK_W-1:0] force_bank = wb_bank[0];

  wire              ent_forced = wb_full & (force_bank == ent_bank);
  wire              pf_forced = wb_full & (force_bank == pf_bank);
  wire              clash = s_ent_valid & s_pf_valid & (ent_bank == pf_bank);

  assign s_ent_ready = ~ent_forced & ~(clash & pf_turn_reg);
  assign s_pf_ready  = ~pf_forced & ~(clash & ~pf_turn_reg);

  wire ent_go = s_ent_valid & s_ent_ready;
  wire pf_go = s_pf_valid & s_pf_ready;

  always @(posedge clk)
    if (!rst_n) pf_turn_reg <= 1'b0;
    else if (clash) pf_turn_reg <= ~pf_turn_reg;

  // ==========================================================================
  // Write buffer fill
  // ==========================================================================
  // A write to an address already buffered overwrites that slot, so every
  // address is held once and slots of one bank drain in any order. A full
  // buffer always drains slot 0, and the new write takes that slot, so no
  // write waits.
  wire wr_take = s_wr_valid;

  wire [WB_DEPTH-1:0] wr_match;
  wire [WB_DEPTH-1:0] ent_match;
  wire [WB_DEPTH-1:0] pf_match;
  wire [WB_DEPTH-1:0] low_free = wb_free & ~(wb_free - 1'b1);
  wire [WB_DEPTH-1:0] full_slot = {{(WB_DEPTH - 1) {1'b0}}, 1'b1};
  wire [WB_DEPTH-1:0] wr_slot = (|wr_match) ? wr_match : wb_full ? full_slot : low_free;

  // ==========================================================================
  // Write buffer slots
  // ==========================================================================
  wire [BANKS-1:0] rd_busy;
  wire [WB_DEPTH-1:0] first_of_bank;
  wire [WB_DEPTH-1:0] drain;
  wire [BANKS-1:0] slot_bank_hot[0:WB_DEPTH-1];
  wire [QD_W-1:0] bank_rdata[0:BANKS-1];

  genvar b, s;
  generate
    for (s = 0; s < WB_DEPTH; s = s + 1) begin : g_slot
      assign wb_bank[s]       = wb_copy_reg[s][BANK_W-1:0];
      assign slot_bank_hot[s] = {{(BANKS - 1) {1'b0}}, 1'b1} << wb_bank[s];
      assign wr_match[s]      = wb_valid_reg[s] & (wb_copy_reg[s] == s_wr_copy);
      assign ent_match[s]     = wb_valid_reg[s] & (wb_copy_reg[s] == s_ent_copy);
      assign pf_match[s]      = wb_valid_reg[s] & (wb_copy_reg[s] == s_pf_copy);

      // Lowest slot of its bank
      wire lower_same_bank;
      if (s == 0) begin : g_first
        assign lower_same_bank = 1'b0;
      end else begin : g_later
        wire [s-1:0] lower;
        genvar o;
        for (o = 0; o < s; o = o + 1) begin : g_lower
          assign lower[o] = wb_valid_reg[o] & (wb_bank[o] == wb_bank[s]);
        end
        assign lower_same_bank = |lower;
      end

      assign first_of_bank[s] = wb_valid_reg[s] & ~lower_same_bank;
      assign drain[s] = first_of_bank[s] & ~(|(slot_bank_hot[s] & rd_busy));

      wire set_wr = wr_take & wr_slot[s];

      // A fresh write wins over a drain of the same slot.
      always @(posedge clk)
        if (!rst_n) wb_valid_reg[s] <= 1'b0;
        else if (set_wr | drain[s]) wb_valid_reg[s] <= set_wr;

      always @(posedge clk)
        if (set_wr) begin
          wb_copy_reg[s] <= s_wr_copy;
          wb_data_reg[s] <= s_wr_qd;
        end
    end

    // ========================================================================
    // Banks
    // ========================================================================
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK = b;

      wire ent_here = ent_go & (ent_bank == BANK);
      wire pf_here = pf_go & (pf_bank == BANK);
      assign rd_busy[b] = ent_here | pf_here;

      // The candidate write comes from the buffer registers alone, so a read
      // only selects between it and the read address.
      wire [WB_DEPTH-1:0] wr_here;
      genvar d;
      for (d = 0; d < WB_DEPTH; d = d + 1) begin : g_drain
        assign wr_here[d] = first_of_bank[d] & slot_bank_hot[d][b];
      end

      wire wr_want = |wr_here;
      wire wr_go = wr_want & ~rd_busy[b];
      wire [INDEX_W-1:0] wr_index = ({INDEX_W{wr_here[0]}} & wb_copy_reg[0][COPY_W-1:BANK_W])
                                  | ({INDEX_W{wr_here[1]}} & wb_copy_reg[1][COPY_W-1:BANK_W])
                                  | ({INDEX_W{wr_here[2]}} & wb_copy_reg[2][COPY_W-1:BANK_W])
                                  | ({INDEX_W{wr_here[3]}} & wb_copy_reg[3][COPY_W-1:BANK_W]);
      wire [   QD_W-1:0] wr_data = ({QD_W{wr_here[0]}} & wb_data_reg[0])
                                 | ({QD_W{wr_here[1]}} & wb_data_reg[1])
                                 | ({QD_W{wr_here[2]}} & wb_data_reg[2])
                                 | ({QD_W{wr_here[3]}} & wb_data_reg[3]);

      wire [INDEX_W-1:0] addr = ({INDEX_W{ent_here}} & s_ent_copy[COPY_W-1:BANK_W])
                              | ({INDEX_W{pf_here}} & s_pf_copy[COPY_W-1:BANK_W])
                              | ({INDEX_W{~rd_busy[b]}} & wr_index);

      rp_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(QD_W)
      ) u_ram (
          .clk  (clk),
          .ce   (rd_busy[b] | wr_go),
          .we   (wr_go),
          .addr (addr),
          .wdata(wr_data),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  // ==========================================================================
  // Read responses
  // ==========================================================================
  wire [WB_DEPTH*QD_W-1:0] wb_data_flat = {
    wb_data_reg[3], wb_data_reg[2], wb_data_reg[1], wb_data_reg[0]
  };
  wire [BANKS*QD_W-1:0] bank_rdata_flat = {
    bank_rdata[3], bank_rdata[2], bank_rdata[1], bank_rdata[0]
  };

  rp_bank_read #(
      .WIDTH   (QD_W),
      .BANK_W  (BANK_W),
      .WB_DEPTH(WB_DEPTH)
  ) u_ent_read (
      .clk       (clk),
      .rst_n     (rst_n),
      .go        (ent_go),
      .bank      (ent_bank),
      .match     (ent_match),
      .wb_data   (wb_data_flat),
      .bank_rdata(bank_rdata_flat),
      .rsp_valid (s_ent_rsp_valid),
      .rsp_data  (s_ent_rsp_qd)
  );

  rp_bank_read #(
      .WIDTH   (QD_W),
      .BANK_W  (BANK_W),
      .WB_DEPTH(WB_DEPTH)
  ) u_pf_read (
      .clk       (clk),
      .rst_n     (rst_n),
      .go        (pf_go),
      .bank      (pf_bank),
      .match     (pf_match),
      .wb_data   (wb_data_flat),
      .bank_rdata(bank_rdata_flat),
      .rsp_valid (s_pf_rsp_valid),
      .rsp_data  (s_pf_rsp_qd)
  );

endmodule
