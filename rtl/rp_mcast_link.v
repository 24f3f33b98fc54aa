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
  // The shared width header defines more than this module uses.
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
  wire [WB_DEPTH-1:0] wb_valid;
  // Only slot 0 is forced into its bank, so the other bank fields go unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WB_DEPTH*BANK_W-1:0] wb_bank_flat;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WB_DEPTH*QD_W-1:0] wb_data_flat;
  wire [WB_DEPTH-1:0] wb_free = ~wb_valid;
  wire wb_full = &wb_valid;

  assign s_wr_ready = 1'b1;

  // ==========================================================================
  // Read arbitration
  // ==========================================================================
  // A full buffer drains slot 0 into its bank and refuses a read there. Two
  // reads of one bank take turns.
  reg               pf_turn_reg;

  wire [BANK_W-1:0] ent_bank = s_ent_copy[BANK_W-1:0];
  wire [BANK_W-1:0] pf_bank = s_pf_copy[BANK_W-1:0];
  wire [BANK_W-1:0] force_bank = wb_bank_flat[BANK_W-1:0];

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
  // A full buffer always drains slot 0, and the new write takes that slot, so
  // no write waits.
  wire wr_take = s_wr_valid;

  wire [WB_DEPTH-1:0] wr_match;
  wire [WB_DEPTH-1:0] ent_match;
  wire [WB_DEPTH-1:0] pf_match;
  wire [WB_DEPTH-1:0] low_free = wb_free & ~(wb_free - 1'b1);
  wire [WB_DEPTH-1:0] full_slot = {{(WB_DEPTH - 1) {1'b0}}, 1'b1};
  wire [WB_DEPTH-1:0] wr_slot = (|wr_match) ? wr_match : wb_full ? full_slot : low_free;

  // ==========================================================================
  // Banks
  // ==========================================================================
  wire [BANKS-1:0] rd_busy;
  wire [BANKS-1:0] wr_want;
  wire [BANKS*INDEX_W-1:0] wr_index;
  wire [BANKS*QD_W-1:0] wr_data;
  wire [BANKS*QD_W-1:0] bank_rdata_flat;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK = b;

      wire ent_here = ent_go & (ent_bank == BANK);
      wire pf_here = pf_go & (pf_bank == BANK);
      assign rd_busy[b] = ent_here | pf_here;

      wire wr_go = wr_want[b] & ~rd_busy[b];
      wire [INDEX_W-1:0] addr = ({INDEX_W{ent_here}} & s_ent_copy[COPY_W-1:BANK_W])
                              | ({INDEX_W{pf_here}} & s_pf_copy[COPY_W-1:BANK_W])
                              | ({INDEX_W{~rd_busy[b]}} & wr_index[b*INDEX_W+:INDEX_W]);

      rp_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(QD_W)
      ) u_ram (
          .clk  (clk),
          .ce   (rd_busy[b] | wr_go),
          .we   (wr_go),
          .addr (addr),
          .wdata(wr_data[b*QD_W+:QD_W]),
          .rdata(bank_rdata_flat[b*QD_W+:QD_W])
      );
    end
  endgenerate

  rp_wbuf #(
      .ADDR_W (COPY_W),
      .DATA_W (QD_W),
      .BANK_W (BANK_W),
      .WRITERS(1),
      .READERS(2)
  ) u_wbuf (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_take         (wr_take),
      .wr_slot         (wr_slot),
      .wr_addr         (s_wr_copy),
      .wr_data         (s_wr_qd),
      .wr_match        (wr_match),
      .rd_addr         ({s_pf_copy, s_ent_copy}),
      .rd_match        ({pf_match, ent_match}),
      .bank_read       (rd_busy),
      .bank_write      (wr_want),
      .bank_write_index(wr_index),
      .bank_write_data (wr_data),
      .slot_valid      (wb_valid),
      .slot_bank       (wb_bank_flat),
      .slot_data       (wb_data_flat)
  );

  // ==========================================================================
  // Read responses
  // ==========================================================================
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
