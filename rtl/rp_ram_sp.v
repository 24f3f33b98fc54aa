// ============================================================================
// rp_ram_sp.v : single-port RAM on flops or fakeram macros
// ============================================================================

module rp_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     ce,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  // ==========================================================================
  // Mapping
  // ==========================================================================
  // verilog_format: off
  localparam ADDR_W       = $clog2(DEPTH);
  localparam FLOP_LIMIT   = 4096;
  localparam USE_MACRO    = (DEPTH * WIDTH > FLOP_LIMIT);

  localparam MACRO_ADDR_W = 11;
  localparam MACRO_DEPTH  = 1 << MACRO_ADDR_W;
  localparam MACRO_WIDTH  = 39;
  localparam ROWS         = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS         = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W        = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_W        = COLS * MACRO_WIDTH;
  // verilog_format: on

  wire read = ce & ~we;

  generate
    if (!USE_MACRO) begin : g_flop

      // ======================================================================
      // Flop array
      // ======================================================================
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;
      wire write = ce & we;

      always @(posedge clk) if (write) mem_reg[addr] <= wdata;

      always @(posedge clk) if (read) rdata_reg <= mem_reg[addr];

      assign rdata = rdata_reg;

    end else begin : g_macro

      // ======================================================================
      // Macro grid
      // ======================================================================
      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [       ROW_W-1:0] row;
      wire [       PAD_W-1:0] wdata_pad;
      wire [  ROWS*PAD_W-1:0] row_data;
      wire [       PAD_W-1:0] read_data;

      reg                     fresh_reg;
      reg  [       WIDTH-1:0] hold_reg;

      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
        assign row = addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_row
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign row = {ROW_W{1'b0}};
      end

      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_nopad
        assign wdata_pad = wdata;
      end

      genvar r, c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row_inst
        // Chip enable of the addressed row only
        wire row_ce = ce & (row == r);

        for (c = 0; c < COLS; c = c + 1) begin : g_col_inst
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_data[r*PAD_W+c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      // The macro output is only defined in the cycle after a read, so the
      // word is kept in hold_reg for every later cycle.
      always @(posedge clk) if (ce | fresh_reg) fresh_reg <= read;

      if (ROWS > 1) begin : g_row_mux
        // Row of the last read
        reg [ROW_W-1:0] row_reg;

        always @(posedge clk) if (read) row_reg <= row;

        assign read_data = row_data[row_reg*PAD_W+:PAD_W];
      end else begin : g_row_one
        assign read_data = row_data;
      end

      always @(posedge clk) if (fresh_reg) hold_reg <= read_data[WIDTH-1:0];

      assign rdata = fresh_reg ? read_data[WIDTH-1:0] : hold_reg;

      if (PAD_W > WIDTH) begin : g_unused
        // verilator lint_off UNUSEDSIGNAL
        // Pad bits above WIDTH are written as zero and never read back.
        wire unused_pad = ^read_data[PAD_W-1:WIDTH];
        // verilator lint_on UNUSEDSIGNAL
      end

    end
  endgenerate

endmodule
