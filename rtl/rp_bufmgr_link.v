// ============================================================================
// rp_bufmgr_link.v : banked link RAM with write buffer
// ============================================================================
`include "rp_tm_defs.vh"

module rp_bufmgr_link #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    clk,
    rst_n,
    lw_valid,
    lw_ready,
    lw_cell,
    lw_next,
    s_ltw_valid,
    s_ltw_ready,
    s_ltw_cell,
    s_ltw_qd,
    s_lrd_valid,
    s_lrd_ready,
    s_lrd_cell,
    s_lrd_rsp_valid,
    s_lrd_rsp_data,
    s_lpf_valid,
    s_lpf_ready,
    s_lpf_cell,
    s_lpf_rsp_valid,
    s_lpf_rsp_data,
    s_wlk_valid,
    s_wlk_ready,
    s_wlk_cell,
    s_wlk_rsp_valid,
    s_wlk_rsp_data,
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

  // intra-packet link writes
  input wire lw_valid;
  output wire lw_ready;
  input wire [CELL_W-1:0] lw_cell;
  input wire [CELL_W-1:0] lw_next;

  // tail link writes
  input wire s_ltw_valid;
  output wire s_ltw_ready;
  input wire [CELL_W-1:0] s_ltw_cell;
  input wire [QD_W-1:0] s_ltw_qd;

  // cell walk reads
  input wire s_lrd_valid;
  output wire s_lrd_ready;
  input wire [CELL_W-1:0] s_lrd_cell;
  output wire s_lrd_rsp_valid;
  output wire [LINK_W-1:0] s_lrd_rsp_data;

  // successor prefetch reads
  input wire s_lpf_valid;
  output wire s_lpf_ready;
  input wire [CELL_W-1:0] s_lpf_cell;
  output wire s_lpf_rsp_valid;
  output wire [LINK_W-1:0] s_lpf_rsp_data;

  // release walker reads
  input wire s_wlk_valid;
  output wire s_wlk_ready;
  input wire [CELL_W-1:0] s_wlk_cell;
  output wire s_wlk_rsp_valid;
  output wire [LINK_W-1:0] s_wlk_rsp_data;

  // status
  output wire [2:0] wb_used;

  // ==========================================================================
  // Parameters
  // ==========================================================================
  localparam BANKS = 8;
  localparam BANK_W = 3;
  localparam BANK_DEPTH = NUM_CELLS / BANKS;
  localparam INDEX_W = CELL_W - BANK_W;
  localparam WB_DEPTH = 4;
  localparam READERS = 3;
  localparam RD_LRD = 0;
  localparam RD_LPF = 1;
  localparam RD_WLK = 2;
  localparam WAIT_W = 3;

  localparam [WAIT_W-1:0] WAIT_LIMIT = 7;

  // ==========================================================================
  // Write buffer state
  // ==========================================================================
  wire [WB_DEPTH-1:0] wb_valid;
  wire [WB_DEPTH*BANK_W-1:0] wb_bank_flat;
  wire [WB_DEPTH*LINK_W-1:0] wb_data_flat;
  wire [BANK_W-1:0] wb_bank[0:WB_DEPTH-1];
  wire [WB_DEPTH-1:0] wb_free = ~wb_valid;

  // Writers stop while fewer than two slots are free, because both writers
  // can be accepted in one cycle.
  wire [         2:0] wb_count = {2'b00, wb_valid[0]} + {2'b00, wb_valid[1]}
                               + {2'b00, wb_valid[2]} + {2'b00, wb_valid[3]};
  wire wb_full = (wb_count > 3'd2);

  assign lw_ready    = ~wb_full;
  assign s_ltw_ready = ~wb_full;
  assign wb_used     = wb_count;

  genvar s;
  generate
    for (s = 0; s < WB_DEPTH; s = s + 1) begin : g_slot_bank
      assign wb_bank[s] = wb_bank_flat[s*BANK_W+:BANK_W];
    end
  endgenerate

  // ==========================================================================
  // Read arbitration
  // ==========================================================================
  reg [WAIT_W-1:0] wlk_wait_reg;

  wire [BANK_W-1:0] lrd_bank = s_lrd_cell[BANK_W-1:0];
  wire [BANK_W-1:0] lpf_bank = s_lpf_cell[BANK_W-1:0];
  wire [BANK_W-1:0] wlk_bank = s_wlk_cell[BANK_W-1:0];

  // The walker goes first after seven refused cycles, ahead of a full buffer.
  wire wlk_urgent = s_wlk_valid & (wlk_wait_reg == WAIT_LIMIT);

  // Lowest valid slot, forced into its bank while the buffer is full
  wire [BANK_W-1:0] force_bank = wb_valid[0] ? wb_bank[0] :
                                 wb_valid[1] ? wb_bank[1] :
                                 wb_valid[2] ? wb_bank[2] : wb_bank[3];
  wire force_on = wb_full;

  wire lrd_blocked = (force_on & (force_bank == lrd_bank)) | (wlk_urgent & (wlk_bank == lrd_bank));
  wire lpf_blocked = (force_on & (force_bank == lpf_bank)) | (wlk_urgent & (wlk_bank == lpf_bank))
                   | (s_lrd_valid & (lrd_bank == lpf_bank));
  wire wlk_blocked = (force_on & (force_bank == wlk_bank)) | (s_lrd_valid & (lrd_bank == wlk_bank))
                   | (s_lpf_valid & (lpf_bank == wlk_bank));

  wire lrd_go = s_lrd_valid & ~lrd_blocked;
  wire lpf_go = s_lpf_valid & ~lpf_blocked;
  wire wlk_go = s_wlk_valid & (wlk_urgent | ~wlk_blocked);

  assign s_lrd_ready = ~lrd_blocked;
  assign s_lpf_ready = ~lpf_blocked;
  assign s_wlk_ready = wlk_urgent | ~wlk_blocked;

  always @(posedge clk)
    if (!rst_n) wlk_wait_reg <= {WAIT_W{1'b0}};
    else if (s_wlk_valid) wlk_wait_reg <= wlk_go ? {WAIT_W{1'b0}} : wlk_wait_reg + 1'b1;

  // ==========================================================================
  // Write buffer fill
  // ==========================================================================
  wire lw_take = lw_valid & ~wb_full;
  wire ltw_take = s_ltw_valid & ~wb_full;
  wire [LINK_W-1:0] lw_data = {{(LINK_W - CELL_W) {1'b0}}, lw_next};

  wire [WB_DEPTH-1:0] lw_match;
  wire [WB_DEPTH-1:0] ltw_match;
  wire [WB_DEPTH-1:0] lrd_match;
  wire [WB_DEPTH-1:0] lpf_match;
  wire [WB_DEPTH-1:0] wlk_match;

  // Intra writes take the lowest free slot and tail writes the highest.
  wire [WB_DEPTH-1:0] low_free = wb_free & ~(wb_free - 1'b1);
  wire [WB_DEPTH-1:0] high_free = wb_free[3] ? 4'b1000 :
                                  wb_free[2] ? 4'b0100 :
                                  wb_free[1] ? 4'b0010 : 4'b0001;

  wire [WB_DEPTH-1:0] lw_slot = (|lw_match) ? lw_match : low_free;
  wire [WB_DEPTH-1:0] ltw_slot = (|ltw_match) ? ltw_match : high_free;

  // ==========================================================================
  // Bank access
  // ==========================================================================
  // Per bank the order is the urgent walker, a forced write, lrd, lpf, the
  // walker, then a plain drain.
  wire [BANKS-1:0] rd_busy;
  wire [BANKS-1:0] wr_want;
  wire [BANKS*INDEX_W-1:0] wr_index;
  wire [BANKS*LINK_W-1:0] wr_data;
  wire [BANKS*LINK_W-1:0] bank_rdata_flat;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK = b;

      wire lrd_want = s_lrd_valid & (lrd_bank == BANK);
      wire lpf_want = s_lpf_valid & (lpf_bank == BANK);
      wire wlk_want = s_wlk_valid & (wlk_bank == BANK);
      wire force_here = force_on & (force_bank == BANK);
      wire urgent_here = wlk_urgent & (wlk_bank == BANK);

      wire lrd_win = lrd_want & ~force_here & ~urgent_here;
      wire lpf_win = lpf_want & ~force_here & ~urgent_here & ~lrd_want;
      wire wlk_win = wlk_want & (wlk_urgent | ~(force_here | lrd_want | lpf_want));
      assign rd_busy[b] = lrd_win | lpf_win | wlk_win;

      wire [INDEX_W-1:0] addr = ({INDEX_W{lrd_win}} & s_lrd_cell[CELL_W-1:BANK_W])
                              | ({INDEX_W{lpf_win}} & s_lpf_cell[CELL_W-1:BANK_W])
                              | ({INDEX_W{wlk_win}} & s_wlk_cell[CELL_W-1:BANK_W])
                              | ({INDEX_W{~rd_busy[b]}} & wr_index[b*INDEX_W+:INDEX_W]);

      rp_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(LINK_W)
      ) u_ram (
          .clk  (clk),
          .ce   (rd_busy[b] | wr_want[b]),
          .we   (~rd_busy[b] & wr_want[b]),
          .addr (addr),
          .wdata(wr_data[b*LINK_W+:LINK_W]),
          .rdata(bank_rdata_flat[b*LINK_W+:LINK_W])
      );
    end
  endgenerate

  rp_wbuf #(
      .ADDR_W (CELL_W),
      .DATA_W (LINK_W),
      .BANK_W (BANK_W),
      .WRITERS(2),
      .READERS(READERS)
  ) u_wbuf (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_take         ({ltw_take, lw_take}),
      .wr_slot         ({ltw_slot, lw_slot}),
      .wr_addr         ({s_ltw_cell, lw_cell}),
      .wr_data         ({s_ltw_qd, lw_data}),
      .wr_match        ({ltw_match, lw_match}),
      .rd_addr         ({s_wlk_cell, s_lpf_cell, s_lrd_cell}),
      .rd_match        ({wlk_match, lpf_match, lrd_match}),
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
  wire [READERS-1:0] rd_go = {wlk_go, lpf_go, lrd_go};
  wire [BANK_W-1:0] rd_bank[0:READERS-1];
  wire [WB_DEPTH-1:0] rd_match[0:READERS-1];
  wire [LINK_W-1:0] rsp_data[0:READERS-1];
  wire [READERS-1:0] rsp_valid;

  assign rd_bank[RD_LRD]  = lrd_bank;
  assign rd_bank[RD_LPF]  = lpf_bank;
  assign rd_bank[RD_WLK]  = wlk_bank;
  assign rd_match[RD_LRD] = lrd_match;
  assign rd_match[RD_LPF] = lpf_match;
  assign rd_match[RD_WLK] = wlk_match;

  genvar r;
  generate
    for (r = 0; r < READERS; r = r + 1) begin : g_reader
      rp_bank_read #(
          .WIDTH   (LINK_W),
          .BANK_W  (BANK_W),
          .WB_DEPTH(WB_DEPTH)
      ) u_read (
          .clk       (clk),
          .rst_n     (rst_n),
          .go        (rd_go[r]),
          .bank      (rd_bank[r]),
          .match     (rd_match[r]),
          .wb_data   (wb_data_flat),
          .bank_rdata(bank_rdata_flat),
          .rsp_valid (rsp_valid[r]),
          .rsp_data  (rsp_data[r])
      );
    end
  endgenerate

  assign s_lrd_rsp_valid = rsp_valid[RD_LRD];
  assign s_lrd_rsp_data  = rsp_data[RD_LRD];
  assign s_lpf_rsp_valid = rsp_valid[RD_LPF];
  assign s_lpf_rsp_data  = rsp_data[RD_LPF];
  assign s_wlk_rsp_valid = rsp_valid[RD_WLK];
  assign s_wlk_rsp_data  = rsp_data[RD_WLK];

endmodule
