// ============================================================================
// rp_csr_ram.v : one-read one-write counter RAM on register files
// ============================================================================

module rp_csr_ram #(
    parameter DEPTH = 144,
    parameter WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     read_en,
    input  wire [$clog2(DEPTH)-1:0] read_addr,
    output wire [        WIDTH-1:0] read_data,
    input  wire                     write_en,
    input  wire [$clog2(DEPTH)-1:0] write_addr,
    input  wire [        WIDTH-1:0] write_data,
    input  wire [        WIDTH-1:0] write_mask
);

  // ==========================================================================
  // Mapping
  // ==========================================================================
  // verilog_format: off
  localparam ADDR_W      = $clog2(DEPTH);
  localparam USE_MACRO   = (DEPTH > 32);

  localparam BIG_ADDR_W  = 7;
  localparam BIG_DEPTH   = 1 << BIG_ADDR_W;
  localparam SMALL_ADDR_W = 6;
  localparam SMALL_DEPTH = 1 << SMALL_ADDR_W;
  localparam MACRO_WIDTH = 64;
  localparam ROWS        = (DEPTH + BIG_DEPTH - 1) / BIG_DEPTH;
  localparam LAST_DEPTH  = DEPTH - (ROWS - 1) * BIG_DEPTH;
  localparam LAST_SMALL  = (LAST_DEPTH <= SMALL_DEPTH);
  localparam COLS        = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W       = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_W       = COLS * MACRO_WIDTH;
  // verilog_format: on

  generate
    if (!USE_MACRO) begin : g_flop

      // ======================================================================
      // Flop array
      // ======================================================================
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk)
        if (write_en)
          mem_reg[write_addr] <= (mem_reg[write_addr] & ~write_mask) | (write_data & write_mask);

      always @(posedge clk) if (read_en) rdata_reg <= mem_reg[read_addr];

      assign read_data = rdata_reg;

    end else begin : g_macro

      // ======================================================================
      // Macro grid
      // ======================================================================
      // Rows of 128 words, and a 64-word macro for a last row that fits one.
      // The top word bit is unused where the only row is a 64-word macro
      /* verilator lint_off UNUSEDSIGNAL */
      wire [BIG_ADDR_W-1:0] read_word;
      wire [BIG_ADDR_W-1:0] write_word;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [     ROW_W-1:0] read_row;
      wire [     ROW_W-1:0] write_row;
      wire [     PAD_W-1:0] wdata_pad;
      wire [     PAD_W-1:0] wmask_pad;
      wire [ROWS*PAD_W-1:0] row_data;
      wire [     PAD_W-1:0] read_pad;

      if (ADDR_W > BIG_ADDR_W) begin : g_rows
        assign read_word  = read_addr[BIG_ADDR_W-1:0];
        assign write_word = write_addr[BIG_ADDR_W-1:0];
        assign read_row   = read_addr[ADDR_W-1:BIG_ADDR_W];
        assign write_row  = write_addr[ADDR_W-1:BIG_ADDR_W];
      end else begin : g_row
        assign read_word  = {{(BIG_ADDR_W - ADDR_W) {1'b0}}, read_addr};
        assign write_word = {{(BIG_ADDR_W - ADDR_W) {1'b0}}, write_addr};
        assign read_row   = {ROW_W{1'b0}};
        assign write_row  = {ROW_W{1'b0}};
      end

      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, write_data};
        assign wmask_pad = {{(PAD_W - WIDTH) {1'b0}}, write_mask};
      end else begin : g_nopad
        assign wdata_pad = write_data;
        assign wmask_pad = write_mask;
      end

      genvar r, c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row_inst
        // Enables of the addressed row only
        wire row_read = read_en & (read_row == r);
        wire row_write = write_en & (write_row == r);

        for (c = 0; c < COLS; c = c + 1) begin : g_col_inst
          if ((r == ROWS - 1) && LAST_SMALL) begin : g_small
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_read),
                .wen_in   (row_write),
                .raddr_in (read_word[SMALL_ADDR_W-1:0]),
                .waddr_in (write_word[SMALL_ADDR_W-1:0]),
                .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in (wmask_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rdata_out(row_data[r*PAD_W+c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_big
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_read),
                .wen_in   (row_write),
                .raddr_in (read_word),
                .waddr_in (write_word),
                .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in (wmask_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rdata_out(row_data[r*PAD_W+c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      if (ROWS > 1) begin : g_row_mux
        // Row of the last read
        reg [ROW_W-1:0] row_reg;

        always @(posedge clk) if (read_en) row_reg <= read_row;

        assign read_pad = row_data[row_reg*PAD_W+:PAD_W];
      end else begin : g_row_one
        assign read_pad = row_data;
      end

      assign read_data = read_pad[WIDTH-1:0];

      if (PAD_W > WIDTH) begin : g_unused
        // verilator lint_off UNUSEDSIGNAL
        // Pad bits above WIDTH are never written and never read back.
        wire unused_pad = ^read_pad[PAD_W-1:WIDTH];
        // verilator lint_on UNUSEDSIGNAL
      end

    end
  endgenerate

endmodule
