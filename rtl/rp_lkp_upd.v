// ============================================================================
// rp_lkp_upd.v : staging buffer, command queue and read capture
// ============================================================================
`include "rp_lkp_defs.vh"

module rp_lkp_upd #(
    parameter QUEUE_DEPTH = 4
) (
    input  wire                             clk,
    input  wire                             rst_n,
    // Staging buffer and read data access
    input  wire                             stage_we,
    input  wire [                      3:0] stage_wstrb,
    input  wire [                      3:0] reg_index,
    input  wire [   `RP_LKP_APB_DATA_W-1:0] reg_wdata,
    output wire [   `RP_LKP_APB_DATA_W-1:0] stage_word,
    output wire [   `RP_LKP_APB_DATA_W-1:0] read_word,
    // Command push
    input  wire                             push_valid,
    output wire                             push_ready,
    input  wire [         `RP_LKP_OP_W-1:0] push_op,
    input  wire [        `RP_LKP_RAM_W-1:0] push_ram,
    input  wire [      `RP_LKP_TADDR_W-1:0] push_addr,
    output wire [$clog2(QUEUE_DEPTH+1)-1:0] queue_count,
    output wire                             commit_queued,
    // Queue head
    output wire                             cmd_valid,
    input  wire                             cmd_launch,
    output wire [         `RP_LKP_OP_W-1:0] cmd_op,
    output wire [        `RP_LKP_RAM_W-1:0] cmd_ram,
    output wire [      `RP_LKP_TADDR_W-1:0] cmd_addr,
    output wire [       `RP_LKP_SLOT_W-1:0] cmd_data,
    // Read capture
    input  wire                             trie_read_valid,
    input  wire [      `RP_LKP_TNODE_W-1:0] trie_read_data,
    input  wire                             acl_read_valid,
    input  wire [      `RP_LKP_ANODE_W-1:0] acl_read_data,
    input  wire                             rule_read_valid,
    input  wire [       `RP_LKP_SLOT_W-1:0] rule_read_data,
    // Completions
    input  wire                             cmd_done,
    output wire [                     31:0] done_count
);

  // verilog_format: off
  localparam WORDS   = `RP_LKP_STAGE_WORDS;
  localparam WORD_W  = `RP_LKP_APB_DATA_W;
  localparam STAGE_W = `RP_LKP_STAGE_W;
  localparam SLOT_W  = `RP_LKP_SLOT_W;
  localparam OP_W    = `RP_LKP_OP_W;
  localparam RAM_W   = `RP_LKP_RAM_W;
  localparam TADDR_W = `RP_LKP_TADDR_W;
  localparam ENTRY_W = OP_W + RAM_W + TADDR_W;
  localparam PTR_W   = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam [31:0] LAST   = QUEUE_DEPTH - 1;
  localparam [31:0] FULL   = QUEUE_DEPTH;
  // verilog_format: on

  integer word;
  integer entry;

  // ==========================================================================
  // Staging buffer
  // ==========================================================================
  reg [STAGE_W-1:0] stage_reg;
  reg [WORD_W-1:0] stage_read;

  // Kept through reset
  always @(posedge clk) begin
    for (word = 0; word < WORDS; word = word + 1) begin
      if (stage_we && reg_index == word[3:0]) begin
        if (stage_wstrb[0]) stage_reg[word*WORD_W+0+:8] <= reg_wdata[7:0];
        if (stage_wstrb[1]) stage_reg[word*WORD_W+8+:8] <= reg_wdata[15:8];
        if (stage_wstrb[2]) stage_reg[word*WORD_W+16+:8] <= reg_wdata[23:16];
        if (stage_wstrb[3]) stage_reg[word*WORD_W+24+:8] <= reg_wdata[31:24];
      end
    end
  end

  always @* begin
    stage_read = {WORD_W{1'b0}};
    for (word = 0; word < WORDS; word = word + 1) begin
      if (reg_index == word[3:0]) stage_read = stage_reg[word*WORD_W+:WORD_W];
    end
  end

  assign stage_word = stage_read;

  // ==========================================================================
  // Command queue
  // ==========================================================================
  reg  [QUEUE_DEPTH*ENTRY_W-1:0] entry_reg;
  reg  [ QUEUE_DEPTH*SLOT_W-1:0] entry_data_reg;
  reg  [        QUEUE_DEPTH-1:0] entry_commit_reg;
  reg  [              PTR_W-1:0] write_ptr_reg;
  reg  [              PTR_W-1:0] read_ptr_reg;
  reg  [            COUNT_W-1:0] count_reg;
  reg                            valid_reg;
  reg                            ready_reg;
  reg                            commit_reg;
  wire                           push;
  wire                           pop;
  wire                           write_wrap;
  wire                           read_wrap;
  reg  [        QUEUE_DEPTH-1:0] commit_next;
  reg  [            COUNT_W-1:0] count_next;
  reg  [            ENTRY_W-1:0] head_entry;
  reg  [             SLOT_W-1:0] head_data;

  assign push = push_valid & ready_reg;
  assign write_wrap = write_ptr_reg == LAST[PTR_W-1:0];
  assign read_wrap = read_ptr_reg == LAST[PTR_W-1:0];
  assign pop = cmd_launch & valid_reg;

  always @* begin
    count_next = count_reg;
    if (push & ~pop) count_next = count_reg + 1'b1;
    else if (pop & ~push) count_next = count_reg - 1'b1;
  end

  always @* begin
    commit_next = entry_commit_reg;
    if (pop) commit_next[read_ptr_reg] = 1'b0;
    if (push) commit_next[write_ptr_reg] = push_op == `RP_LKP_OP_COMMIT;
  end

  // Entry contents, not reset
  always @(posedge clk) begin
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      if (push && write_ptr_reg == entry[PTR_W-1:0]) begin
        entry_reg[entry*ENTRY_W+:ENTRY_W]    <= {push_op, push_ram, push_addr};
        entry_data_reg[entry*SLOT_W+:SLOT_W] <= stage_reg[SLOT_W-1:0];
      end
    end
  end

  // Pointers and flags
  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg    <= {PTR_W{1'b0}};
      read_ptr_reg     <= {PTR_W{1'b0}};
      count_reg        <= {COUNT_W{1'b0}};
      valid_reg        <= 1'b0;
      ready_reg        <= 1'b1;
      commit_reg       <= 1'b0;
      entry_commit_reg <= {QUEUE_DEPTH{1'b0}};
    end else if (push | pop) begin
      if (push) write_ptr_reg <= write_wrap ? {PTR_W{1'b0}} : write_ptr_reg + 1'b1;
      if (pop) read_ptr_reg <= read_wrap ? {PTR_W{1'b0}} : read_ptr_reg + 1'b1;
      count_reg        <= count_next;
      valid_reg        <= count_next != {COUNT_W{1'b0}};
      ready_reg        <= count_next != FULL[COUNT_W-1:0];
      commit_reg       <= |commit_next;
      entry_commit_reg <= commit_next;
    end
  end

  always @* begin
    head_entry = {ENTRY_W{1'b0}};
    head_data  = {SLOT_W{1'b0}};
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      if (read_ptr_reg == entry[PTR_W-1:0]) begin
        head_entry = entry_reg[entry*ENTRY_W+:ENTRY_W];
        head_data  = entry_data_reg[entry*SLOT_W+:SLOT_W];
      end
    end
  end

  assign push_ready    = ready_reg;
  assign queue_count   = count_reg;
  assign commit_queued = commit_reg;
  assign cmd_valid     = valid_reg;
  assign cmd_op        = head_entry[ENTRY_W-1-:OP_W];
  assign cmd_ram       = head_entry[TADDR_W+:RAM_W];
  assign cmd_addr      = head_entry[TADDR_W-1:0];
  assign cmd_data      = head_data;

  // ==========================================================================
  // Read capture
  // ==========================================================================
  reg [STAGE_W-1:0] rdata_reg;
  reg [ WORD_W-1:0] rdata_read;

  // One READ at a time reaches its RAM
  always @(posedge clk) begin
    if (trie_read_valid) rdata_reg <= {{(STAGE_W - `RP_LKP_TNODE_W) {1'b0}}, trie_read_data};
    else if (acl_read_valid) rdata_reg <= {{(STAGE_W - `RP_LKP_ANODE_W) {1'b0}}, acl_read_data};
    else if (rule_read_valid) rdata_reg <= {{(STAGE_W - SLOT_W) {1'b0}}, rule_read_data};
  end

  always @* begin
    rdata_read = {WORD_W{1'b0}};
    for (word = 0; word < WORDS; word = word + 1) begin
      if (reg_index == word[3:0]) rdata_read = rdata_reg[word*WORD_W+:WORD_W];
    end
  end

  assign read_word = rdata_read;

  // ==========================================================================
  // Completed commands
  // ==========================================================================
  reg [31:0] done_reg;

  always @(posedge clk) begin
    if (!rst_n) done_reg <= 32'd0;
    else if (cmd_done) done_reg <= done_reg + 32'd1;
  end

  assign done_count = done_reg;

endmodule
