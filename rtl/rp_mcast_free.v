// ============================================================================
// rp_mcast_free.v : copy index free list of one bank
// ============================================================================

module rp_mcast_free #(
    parameter ENTRIES = 2048
) (
    clk,
    rst_n,
    alloc_valid,
    alloc_index,
    alloc_take,
    rel0_valid,
    rel0_index,
    rel1_valid,
    rel1_index,
    free_count
);

  localparam INDEX_W = $clog2(ENTRIES);
  localparam COUNT_W = INDEX_W + 1;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // allocation
  output wire alloc_valid;
  output wire [INDEX_W-1:0] alloc_index;
  input wire alloc_take;

  // releases
  input wire rel0_valid;
  input wire [INDEX_W-1:0] rel0_index;
  input wire rel1_valid;
  input wire [INDEX_W-1:0] rel1_index;

  // status
  output wire [COUNT_W-1:0] free_count;

  // ==========================================================================
  // Parameters
  // ==========================================================================
  // verilog_format: off
  localparam STACK_WORDS  = ENTRIES / 2;
  localparam STACK_ADDR_W = $clog2(STACK_WORDS);
  localparam SP_W         = STACK_ADDR_W + 1;
  localparam PAIR_W       = 2 * INDEX_W;
  // verilog_format: on

  localparam integer ALL_INT = ENTRIES;
  localparam [COUNT_W-1:0] ALL_ENTRIES = ALL_INT[COUNT_W-1:0];

  // ==========================================================================
  // State
  // ==========================================================================
  reg  [COUNT_W-1:0] first_use_reg;
  reg  [   SP_W-1:0] sp_reg;
  reg  [COUNT_W-1:0] free_count_reg;

  wire               cache_any;
  wire [INDEX_W-1:0] cache_top;
  wire               spill;
  wire [ PAIR_W-1:0] spill_pair;
  wire               refill_room;
  wire [ PAIR_W-1:0] stack_rdata;

  // ==========================================================================
  // Allocation source
  // ==========================================================================
  // Two entries wait in an output queue, which the cache refills whenever it
  // is not full. An allocation then only takes the queue head, and the cache
  // sees no late signal. Never-used entries are handed out in order after
  // reset, so the stack RAM is never read before it is written.
  reg  [        1:0] out_count_reg;
  reg  [INDEX_W-1:0] out0_reg;
  reg  [INDEX_W-1:0] out1_reg;

  wire               first_use_any = ~first_use_reg[INDEX_W];
  wire               feed = ~out_count_reg[1] & (cache_any | first_use_any);
  wire [INDEX_W-1:0] feed_index = cache_any ? cache_top : first_use_reg[INDEX_W-1:0];
  wire               pop = feed & cache_any;
  wire               first_use_take = feed & ~cache_any;

  assign alloc_valid = (out_count_reg != 2'd0);
  assign alloc_index = out0_reg;

  always @(posedge clk)
    if (!rst_n) first_use_reg <= {COUNT_W{1'b0}};
    else if (first_use_take) first_use_reg <= first_use_reg + 1'b1;

  // Output queue
  wire       out_one = (out_count_reg == 2'd1);
  wire       out0_en = alloc_take ? (out_count_reg[1] | feed) : (feed & ~out_one);
  wire       out1_en = feed & out_one & ~alloc_take;
  wire       out_count_en = alloc_take ^ feed;
  wire [1:0] out_count_next = alloc_take ? out_count_reg - 1'b1 : out_count_reg + 1'b1;

  always @(posedge clk)
    if (!rst_n) out_count_reg <= 2'd0;
    else if (out_count_en) out_count_reg <= out_count_next;

  always @(posedge clk) if (out0_en) out0_reg <= out_count_reg[1] ? out1_reg : feed_index;

  always @(posedge clk) if (out1_en) out1_reg <= feed_index;

  // ==========================================================================
  // Cache and stack
  // ==========================================================================
  wire            stack_any = (sp_reg != {SP_W{1'b0}});
  wire            refill = ~first_use_any & stack_any & refill_room;
  wire [SP_W-1:0] sp_dec = sp_reg - 1'b1;

  rp_free_cache #(
      .WIDTH(INDEX_W)
  ) u_cache (
      .clk        (clk),
      .rst_n      (rst_n),
      .pop        (pop),
      .refill     (refill),
      .refill_pair(stack_rdata),
      .rel0_valid (rel0_valid),
      .rel0_entry (rel0_index),
      .rel1_valid (rel1_valid),
      .rel1_entry (rel1_index),
      .any        (cache_any),
      .top        (cache_top),
      .spill      (spill),
      .spill_pair (spill_pair),
      .refill_room(refill_room)
  );

  always @(posedge clk)
    if (!rst_n) sp_reg <= {SP_W{1'b0}};
    else if (spill | refill) sp_reg <= spill ? sp_reg + 1'b1 : sp_dec;

  rp_ram_sp #(
      .DEPTH(STACK_WORDS),
      .WIDTH(PAIR_W)
  ) u_stack (
      .clk  (clk),
      .ce   (spill | refill),
      .we   (spill),
      .addr (spill ? sp_reg[STACK_ADDR_W-1:0] : sp_dec[STACK_ADDR_W-1:0]),
      .wdata(spill_pair),
      .rdata(stack_rdata)
  );

  // ==========================================================================
  // Free count
  // ==========================================================================
  wire [COUNT_W-1:0] free_count_next = free_count_reg + {{(COUNT_W - 1) {1'b0}}, rel0_valid}
                                     + {{(COUNT_W - 1) {1'b0}}, rel1_valid}
                                     - {{(COUNT_W - 1) {1'b0}}, alloc_take};

  always @(posedge clk)
    if (!rst_n) free_count_reg <= ALL_ENTRIES;
    else if (rel0_valid | rel1_valid | alloc_take) free_count_reg <= free_count_next;

  assign free_count = free_count_reg;

endmodule
