// ============================================================================
// rp_wbuf.v : four-slot write buffer in front of RAM banks
// ============================================================================

module rp_wbuf #(
    parameter ADDR_W  = 14,
    parameter DATA_W  = 38,
    parameter BANK_W  = 3,
    parameter WRITERS = 2,
    parameter READERS = 3
) (
    clk,
    rst_n,
    wr_take,
    wr_slot,
    wr_addr,
    wr_data,
    wr_match,
    rd_addr,
    rd_match,
    bank_read,
    bank_write,
    bank_write_index,
    bank_write_data,
    slot_valid,
    slot_bank,
    slot_data
);

  // ==========================================================================
  // Parameters
  // ==========================================================================
  // verilog_format: off
  localparam DEPTH      = 4;
  localparam BANKS      = 1 << BANK_W;
  localparam INDEX_W    = ADDR_W - BANK_W;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // writes, each with a one-hot slot
  input wire [WRITERS-1:0] wr_take;
  input wire [WRITERS*DEPTH-1:0] wr_slot;
  input wire [WRITERS*ADDR_W-1:0] wr_addr;
  input wire [WRITERS*DATA_W-1:0] wr_data;
  output wire [WRITERS*DEPTH-1:0] wr_match;

  // read address compare
  input wire [READERS*ADDR_W-1:0] rd_addr;
  output wire [READERS*DEPTH-1:0] rd_match;

  // bank writes, taken where the bank has no read
  input wire [BANKS-1:0] bank_read;
  output wire [BANKS-1:0] bank_write;
  output wire [BANKS*INDEX_W-1:0] bank_write_index;
  output wire [BANKS*DATA_W-1:0] bank_write_data;

  // slot state
  output wire [DEPTH-1:0] slot_valid;
  output wire [DEPTH*BANK_W-1:0] slot_bank;
  output wire [DEPTH*DATA_W-1:0] slot_data;

  // ==========================================================================
  // Slots
  // ==========================================================================
  // Every address is held in one slot at most, because a write to a buffered
  // address overwrites its slot. A read therefore matches one slot at most.
  reg  [ DEPTH-1:0] valid_reg;
  reg  [ADDR_W-1:0] addr_reg      [0:DEPTH-1];
  reg  [DATA_W-1:0] data_reg      [0:DEPTH-1];

  wire [BANK_W-1:0] bank          [0:DEPTH-1];
  wire [ BANKS-1:0] slot_bank_hot [0:DEPTH-1];
  wire [ DEPTH-1:0] first_of_bank;
  wire [ DEPTH-1:0] drain;

  genvar s, w, r, b;
  generate
    for (s = 0; s < DEPTH; s = s + 1) begin : g_slot
      assign bank[s]          = addr_reg[s][BANK_W-1:0];
      assign slot_bank_hot[s] = {{(BANKS - 1) {1'b0}}, 1'b1} << bank[s];

      for (w = 0; w < WRITERS; w = w + 1) begin : g_wr_match
        assign wr_match[w*DEPTH+s] = valid_reg[s] & (addr_reg[s] == wr_addr[w*ADDR_W+:ADDR_W]);
      end

      for (r = 0; r < READERS; r = r + 1) begin : g_rd_match
        assign rd_match[r*DEPTH+s] = valid_reg[s] & (addr_reg[s] == rd_addr[r*ADDR_W+:ADDR_W]);
      end

      // Lowest slot of its bank
      wire lower_same_bank;
      if (s == 0) begin : g_first
        assign lower_same_bank = 1'b0;
      end else begin : g_later
        wire [s-1:0] lower;
        genvar o;
        for (o = 0; o < s; o = o + 1) begin : g_lower
          assign lower[o] = valid_reg[o] & (bank[o] == bank[s]);
        end
        assign lower_same_bank = |lower;
      end

      assign first_of_bank[s] = valid_reg[s] & ~lower_same_bank;
      assign drain[s]         = first_of_bank[s] & ~(|(slot_bank_hot[s] & bank_read));

      // Writer 0 goes first where two writers name one slot
      wire [WRITERS-1:0] set_by;
      for (w = 0; w < WRITERS; w = w + 1) begin : g_set
        assign set_by[w] = wr_take[w] & wr_slot[w*DEPTH+s];
      end

      wire                 set = |set_by;
      reg     [ADDR_W-1:0] set_addr;
      reg     [DATA_W-1:0] set_data;
      integer              writer;

      always @(*) begin
        set_addr = wr_addr[(WRITERS-1)*ADDR_W+:ADDR_W];
        set_data = wr_data[(WRITERS-1)*DATA_W+:DATA_W];
        for (writer = WRITERS - 2; writer >= 0; writer = writer - 1) begin
          if (set_by[writer]) begin
            set_addr = wr_addr[writer*ADDR_W+:ADDR_W];
            set_data = wr_data[writer*DATA_W+:DATA_W];
          end
        end
      end

      // A fresh write wins over a drain of the same slot.
      always @(posedge clk)
        if (!rst_n) valid_reg[s] <= 1'b0;
        else if (set | drain[s]) valid_reg[s] <= set;

      always @(posedge clk)
        if (set) begin
          addr_reg[s] <= set_addr;
          data_reg[s] <= set_data;
        end

      assign slot_bank[s*BANK_W+:BANK_W] = bank[s];
      assign slot_data[s*DATA_W+:DATA_W] = data_reg[s];
    end

    // ========================================================================
    // Bank write candidates
    // ========================================================================
    // The candidate write of a bank comes from the slot registers alone, so a
    // read only selects between it and the read address.
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire [DEPTH-1:0] wr_here;
      genvar d;
      for (d = 0; d < DEPTH; d = d + 1) begin : g_drain
        assign wr_here[d] = first_of_bank[d] & slot_bank_hot[d][b];
      end

      assign bank_write[b] = |wr_here;
      assign bank_write_index[b*INDEX_W+:INDEX_W] =
          ({INDEX_W{wr_here[0]}} & addr_reg[0][ADDR_W-1:BANK_W])
        | ({INDEX_W{wr_here[1]}} & addr_reg[1][ADDR_W-1:BANK_W])
        | ({INDEX_W{wr_here[2]}} & addr_reg[2][ADDR_W-1:BANK_W])
        | ({INDEX_W{wr_here[3]}} & addr_reg[3][ADDR_W-1:BANK_W]);
      assign bank_write_data[b*DATA_W+:DATA_W] =
          ({DATA_W{wr_here[0]}} & data_reg[0])
        | ({DATA_W{wr_here[1]}} & data_reg[1])
        | ({DATA_W{wr_here[2]}} & data_reg[2])
        | ({DATA_W{wr_here[3]}} & data_reg[3]);
    end
  endgenerate

  assign slot_valid = valid_reg;

endmodule
