// ============================================================================
// rp_bufmgr_freelist.v : cell pointer free list
// ============================================================================
`include "rp_tm_defs.vh"

module rp_bufmgr_freelist #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    clk,
    rst_n,
    alloc_valid,
    alloc_cell,
    alloc_take,
    rel0_valid,
    rel0_cell,
    rel1_valid,
    rel1_cell,
    free_count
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

  // allocation
  output wire alloc_valid;
  output wire [CELL_W-1:0] alloc_cell;
  input wire alloc_take;

  // releases
  input wire rel0_valid;
  input wire [CELL_W-1:0] rel0_cell;
  input wire rel1_valid;
  input wire [CELL_W-1:0] rel1_cell;

  // status
  output wire [CNT_W-1:0] free_count;

  // ==========================================================================
  // Parameters
  // ==========================================================================
  localparam BANK_WORDS = NUM_CELLS / 4;
  localparam BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam SP_W = BANK_ADDR_W + 1;
  localparam PAIR_W = 2 * CELL_W;

  localparam [CNT_W-1:0] ALL_CELLS = NUM_CELLS[CNT_W-1:0];

  // ==========================================================================
  // State
  // ==========================================================================
  reg [CNT_W-1:0] first_use_reg;
  reg [SP_W-1:0] sp0_reg;
  reg [SP_W-1:0] sp1_reg;
  reg refill_bank_reg;
  reg [CNT_W-1:0] free_count_reg;

  wire [PAIR_W-1:0] bank0_rdata;
  wire [PAIR_W-1:0] bank1_rdata;

  wire cache_any;
  wire [CELL_W-1:0] cache_top;
  wire spill;
  wire [PAIR_W-1:0] spill_pair;
  wire refill_room;

  // ==========================================================================
  // Allocation source
  // ==========================================================================
  wire first_use_any = ~first_use_reg[CELL_W];

  wire from_cache = cache_any;
  wire from_first = ~cache_any & first_use_any;
  wire from_rel0 = ~cache_any & ~first_use_any & rel0_valid;
  wire from_rel1 = ~cache_any & ~first_use_any & ~rel0_valid & rel1_valid;

  assign alloc_valid = cache_any | first_use_any | rel0_valid | rel1_valid;
  assign alloc_cell  = from_cache ? cache_top :
                       from_first ? first_use_reg[CELL_W-1:0] :
                       from_rel0  ? rel0_cell : rel1_cell;

  wire pop = alloc_take & from_cache;
  wire push0 = rel0_valid & ~(alloc_take & from_rel0);
  wire push1 = rel1_valid & ~(alloc_take & from_rel1);

  always @(posedge clk)
    if (!rst_n) first_use_reg <= {CNT_W{1'b0}};
    else if (alloc_take & from_first) first_use_reg <= first_use_reg + 1'b1;

  // ==========================================================================
  // Spill and refill
  // ==========================================================================
  wire            spill_bank = (sp1_reg < sp0_reg);

  wire            stack_any = (sp0_reg != {SP_W{1'b0}}) | (sp1_reg != {SP_W{1'b0}});
  wire            refill = ~first_use_any & stack_any & refill_room;
  wire            refill_bank = (sp1_reg > sp0_reg);

  wire            bank0_push = spill & ~spill_bank;
  wire            bank1_push = spill & spill_bank;
  wire            bank0_pop = refill & ~refill_bank;
  wire            bank1_pop = refill & refill_bank;

  wire [SP_W-1:0] sp0_dec = sp0_reg - 1'b1;
  wire [SP_W-1:0] sp1_dec = sp1_reg - 1'b1;

  always @(posedge clk)
    if (!rst_n) sp0_reg <= {SP_W{1'b0}};
    else if (bank0_push | bank0_pop) sp0_reg <= bank0_push ? sp0_reg + 1'b1 : sp0_dec;

  always @(posedge clk)
    if (!rst_n) sp1_reg <= {SP_W{1'b0}};
    else if (bank1_push | bank1_pop) sp1_reg <= bank1_push ? sp1_reg + 1'b1 : sp1_dec;

  always @(posedge clk) if (refill) refill_bank_reg <= refill_bank;

  // ==========================================================================
  // Stack RAMs
  // ==========================================================================
  rp_ram_sp #(
      .DEPTH(BANK_WORDS),
      .WIDTH(PAIR_W)
  ) u_bank0 (
      .clk  (clk),
      .ce   (bank0_push | bank0_pop),
      .we   (bank0_push),
      .addr (bank0_push ? sp0_reg[BANK_ADDR_W-1:0] : sp0_dec[BANK_ADDR_W-1:0]),
      .wdata(spill_pair),
      .rdata(bank0_rdata)
  );

  rp_ram_sp #(
      .DEPTH(BANK_WORDS),
      .WIDTH(PAIR_W)
  ) u_bank1 (
      .clk  (clk),
      .ce   (bank1_push | bank1_pop),
      .we   (bank1_push),
      .addr (bank1_push ? sp1_reg[BANK_ADDR_W-1:0] : sp1_dec[BANK_ADDR_W-1:0]),
      .wdata(spill_pair),
      .rdata(bank1_rdata)
  );

  wire [PAIR_W-1:0] refill_pair = refill_bank_reg ? bank1_rdata : bank0_rdata;

  // ==========================================================================
  // Cache
  // ==========================================================================
  rp_free_cache #(
      .WIDTH(CELL_W)
  ) u_cache (
      .clk        (clk),
      .rst_n      (rst_n),
      .pop        (pop),
      .refill     (refill),
      .refill_pair(refill_pair),
      .rel0_valid (push0),
      .rel0_entry (rel0_cell),
      .rel1_valid (push1),
      .rel1_entry (rel1_cell),
      .any        (cache_any),
      .top        (cache_top),
      .spill      (spill),
      .spill_pair (spill_pair),
      .refill_room(refill_room)
  );

  // ==========================================================================
  // Free count
  // ==========================================================================
  wire [CNT_W-1:0] free_count_next = free_count_reg + {{(CNT_W - 1) {1'b0}}, rel0_valid}
                                   + {{(CNT_W - 1) {1'b0}}, rel1_valid}
                                   - {{(CNT_W - 1) {1'b0}}, alloc_take};

  always @(posedge clk)
    if (!rst_n) free_count_reg <= ALL_CELLS;
    else if (rel0_valid | rel1_valid | alloc_take) free_count_reg <= free_count_next;

  assign free_count = free_count_reg;

endmodule
