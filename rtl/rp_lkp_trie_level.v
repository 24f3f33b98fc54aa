// ============================================================================
// rp_lkp_trie_level.v : one trie level of the route walk
// ============================================================================
`include "rp_lkp_defs.vh"

module rp_lkp_trie_level #(
    parameter LEVEL      = 0,
    parameter DEPTH      = 64,
    parameter NEXT_DEPTH = 512,
    parameter V4_LAST    = 5,
    parameter V6_LAST    = 10
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Slot into the level
    input  wire                       s_valid,
    input  wire                       s_cmd,
    input  wire [   `RP_LKP_OP_W-1:0] s_op,
    input  wire [  `RP_LKP_RAM_W-1:0] s_ram,
    input  wire [`RP_LKP_TADDR_W-1:0] s_addr,
    input  wire                       s_reads,
    input  wire [`RP_LKP_TNODE_W-1:0] s_lane,
    input  wire                       s_best_valid,
    input  wire [  `RP_LKP_TADDR_W:0] s_best_addr,
    input  wire [ `RP_LKP_PLEN_W-1:0] s_best_len,
    input  wire                       s_error,
    input  wire [  `RP_LKP_ERR_W-1:0] s_error_info,
    // Slot out of the level
    output wire                       m_valid,
    output wire                       m_cmd,
    output wire [   `RP_LKP_OP_W-1:0] m_op,
    output wire [  `RP_LKP_RAM_W-1:0] m_ram,
    output wire [`RP_LKP_TADDR_W-1:0] m_addr,
    output wire                       m_reads,
    output wire [`RP_LKP_TNODE_W-1:0] m_lane,
    output wire                       m_best_valid,
    output wire [  `RP_LKP_TADDR_W:0] m_best_addr,
    output wire [ `RP_LKP_PLEN_W-1:0] m_best_len,
    output wire                       m_error,
    output wire [  `RP_LKP_ERR_W-1:0] m_error_info,
    // Node RAM requests of the slot in the read stage
    output wire                       ram_lookup,
    output wire                       ram_write,
    output wire                       ram_read,
    // Word of a READ bubble, in the cycle after its access
    output wire                       read_valid,
    output wire [`RP_LKP_TNODE_W-1:0] read_data
);

  // ==========================================================================
  // Geometry
  // ==========================================================================
  // verilog_format: off
  localparam ADDR_W      = $clog2(DEPTH);
  localparam LANE_W      = `RP_LKP_TNODE_W;
  localparam STRIDE      = `RP_LKP_STRIDE;
  localparam IBM_W       = `RP_LKP_TN_IBM_W;
  localparam EBM_W       = `RP_LKP_TN_EBM_W;
  localparam ICOUNT_W    = $clog2(IBM_W + 1);
  localparam ECOUNT_W    = $clog2(EBM_W + 1);
  localparam BEST_W      = `RP_LKP_TADDR_W + 1;
  localparam PART_W      = STRIDE * (STRIDE + 3) / 2;
  localparam FULL_W      = (STRIDE - 1) * (STRIDE + 2) / 2;
  localparam KEY_MSB     = `RP_LKP_WALK_W - 1 - STRIDE * LEVEL;
  localparam FAMILY_BIT  = `RP_LKP_WALK_W;
  localparam [7:0]  LEN_BASE   = STRIDE * LEVEL;
  localparam [3:0]  LEVEL_ID   = LEVEL;
  localparam [3:0]  NEXT_ID    = LEVEL + 1;
  localparam [BEST_W-1:0] NEXT_LIMIT = NEXT_DEPTH[BEST_W-1:0];
  localparam [`RP_LKP_RAM_W-1:0] RAM_ID = LEVEL;
  // verilog_format: on

  // ==========================================================================
  // Stage 1: node read
  // ==========================================================================
  wire              bubble_here = s_valid & s_cmd & (s_ram == RAM_ID);
  wire [LANE_W-1:0] node;

  assign ram_lookup = s_valid & s_reads;
  assign ram_write  = bubble_here & (s_op == `RP_LKP_OP_WRITE);
  assign ram_read   = bubble_here & (s_op == `RP_LKP_OP_READ);

  rp_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(LANE_W)
  ) u_node_ram (
      .clk  (clk),
      .ce   (ram_lookup | ram_write | ram_read),
      .we   (ram_write),
      .addr (s_addr[ADDR_W-1:0]),
      .wdata(s_lane),
      .rdata(node)
  );

  reg                       fetch_valid_reg;
  reg                       fetch_cmd_reg;
  reg [   `RP_LKP_OP_W-1:0] fetch_op_reg;
  reg [  `RP_LKP_RAM_W-1:0] fetch_ram_reg;
  reg [`RP_LKP_TADDR_W-1:0] fetch_addr_reg;
  reg                       fetch_reads_reg;
  reg                       fetch_read_reg;
  reg [         LANE_W-1:0] fetch_lane_reg;
  reg                       fetch_best_valid_reg;
  reg [         BEST_W-1:0] fetch_best_addr_reg;
  reg [ `RP_LKP_PLEN_W-1:0] fetch_best_len_reg;
  reg                       fetch_error_reg;
  reg [  `RP_LKP_ERR_W-1:0] fetch_error_info_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid_reg <= 1'b0;
    end else begin
      fetch_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      fetch_cmd_reg        <= s_cmd;
      fetch_op_reg         <= s_op;
      fetch_ram_reg        <= s_ram;
      fetch_addr_reg       <= s_addr;
      fetch_reads_reg      <= s_reads;
      fetch_read_reg       <= ram_read;
      fetch_lane_reg       <= s_lane;
      fetch_best_valid_reg <= s_best_valid;
      fetch_best_addr_reg  <= s_best_addr;
      fetch_best_len_reg   <= s_best_len;
      fetch_error_reg      <= s_error;
      fetch_error_info_reg <= s_error_info;
    end
  end

  assign read_valid = fetch_valid_reg & fetch_read_reg;
  assign read_data  = node;

  // ==========================================================================
  // Stage 2: bit selects and population counts
  // ==========================================================================
  wire [STRIDE-1:0] chunk = fetch_lane_reg[KEY_MSB-:STRIDE];
  wire [ IBM_W-1:0] ibm = node[`RP_LKP_TN_IBM_LSB+:IBM_W];
  wire [ EBM_W-1:0] ebm = node[`RP_LKP_TN_EBM_LSB+:EBM_W];

  // Per length l, its group of the internal bitmap: the bit on the key's
  // path, the bits below that one, and the whole group for the longer lengths
  wire [STRIDE-1:0] length_hit;
  wire [PART_W-1:0] part_count;
  wire [FULL_W-1:0] full_count;

  genvar l;
  generate
    for (l = 1; l <= STRIDE; l = l + 1) begin : g_length
      localparam GROUP_LSB = (1 << l) - 2;
      localparam GROUP_W = 1 << l;
      localparam COUNT_W = l + 1;
      localparam OFFSET = (l - 1) * (l + 2) / 2;

      wire [GROUP_W-1:0] group = ibm[GROUP_LSB+:GROUP_W];
      wire [      l-1:0] position = chunk[STRIDE-1-:l];

      assign length_hit[l-1] = group[position];

      rp_lkp_popcount #(
          .WIDTH  (GROUP_W),
          .COUNT_W(COUNT_W)
      ) u_part (
          .bits (group & ~({GROUP_W{1'b1}} << position)),
          .count(part_count[OFFSET+:COUNT_W])
      );

      if (l < STRIDE) begin : g_full
        rp_lkp_popcount #(
            .WIDTH  (GROUP_W),
            .COUNT_W(COUNT_W)
        ) u_full (
            .bits (group),
            .count(full_count[OFFSET+:COUNT_W])
        );
      end
    end
  endgenerate

  wire [   EBM_W-1:0] below_chunk = ~({EBM_W{1'b1}} << chunk);
  wire [ECOUNT_W-1:0] child_count;

  rp_lkp_popcount #(
      .WIDTH  (EBM_W),
      .COUNT_W(ECOUNT_W)
  ) u_child_count (
      .bits (ebm & below_chunk),
      .count(child_count)
  );

  reg                       count_valid_reg;
  reg                       count_cmd_reg;
  reg [   `RP_LKP_OP_W-1:0] count_op_reg;
  reg [  `RP_LKP_RAM_W-1:0] count_ram_reg;
  reg [`RP_LKP_TADDR_W-1:0] count_addr_reg;
  reg [         LANE_W-1:0] count_lane_reg;
  reg                       count_best_valid_reg;
  reg [         BEST_W-1:0] count_best_addr_reg;
  reg [ `RP_LKP_PLEN_W-1:0] count_best_len_reg;
  reg                       count_error_reg;
  reg [  `RP_LKP_ERR_W-1:0] count_error_info_reg;
  reg [         STRIDE-1:0] count_hit_reg;
  reg [         PART_W-1:0] count_part_reg;
  reg [         FULL_W-1:0] count_full_reg;
  reg                       count_child_reg;
  reg [       ECOUNT_W-1:0] count_child_index_reg;
  reg [`RP_LKP_TADDR_W-1:0] count_rbase_reg;
  reg [`RP_LKP_TADDR_W-1:0] count_cbase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_valid_reg <= 1'b0;
    end else begin
      count_valid_reg <= fetch_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (fetch_valid_reg) begin
      count_cmd_reg         <= fetch_cmd_reg;
      count_op_reg          <= fetch_op_reg;
      count_ram_reg         <= fetch_ram_reg;
      count_addr_reg        <= fetch_addr_reg;
      count_lane_reg        <= fetch_lane_reg;
      count_best_valid_reg  <= fetch_best_valid_reg;
      count_best_addr_reg   <= fetch_best_addr_reg;
      count_best_len_reg    <= fetch_best_len_reg;
      count_error_reg       <= fetch_error_reg;
      count_error_info_reg  <= fetch_error_info_reg;
      count_hit_reg         <= {STRIDE{fetch_reads_reg}} & length_hit;
      count_part_reg        <= part_count;
      count_full_reg        <= full_count;
      count_child_reg       <= fetch_reads_reg & ebm[chunk];
      count_child_index_reg <= child_count;
      count_rbase_reg       <= node[`RP_LKP_TN_RBASE_LSB+:`RP_LKP_TADDR_W];
      count_cbase_reg       <= node[`RP_LKP_TN_CBASE_LSB+:`RP_LKP_TADDR_W];
    end
  end

  // ==========================================================================
  // Stage 3: base adds and next address
  // ==========================================================================
  // Counts of each length widened to one size
  wire [STRIDE*ICOUNT_W-1:0] part_slot;
  wire [STRIDE*ICOUNT_W-1:0] full_slot;

  generate
    for (l = 1; l <= STRIDE; l = l + 1) begin : g_slot
      localparam COUNT_W = l + 1;
      localparam OFFSET = (l - 1) * (l + 2) / 2;

      assign part_slot[(l-1)*ICOUNT_W+:ICOUNT_W] = {
        {(ICOUNT_W - COUNT_W) {1'b0}}, count_part_reg[OFFSET+:COUNT_W]
      };

      if (l < STRIDE) begin : g_full
        assign full_slot[(l-1)*ICOUNT_W+:ICOUNT_W] = {
          {(ICOUNT_W - COUNT_W) {1'b0}}, count_full_reg[OFFSET+:COUNT_W]
        };
      end else begin : g_none
        assign full_slot[(l-1)*ICOUNT_W+:ICOUNT_W] = {ICOUNT_W{1'b0}};
      end
    end
  endgenerate

  // Longest length whose bit is set, and the prefix bits below its index
  reg                    match;
  reg     [         2:0] match_length;
  reg     [ICOUNT_W-1:0] match_part;
  reg     [ICOUNT_W-1:0] match_below;
  reg     [ICOUNT_W-1:0] group_below;
  integer                length;

  always @(*) begin
    match        = 1'b0;
    match_length = 3'd0;
    match_part   = {ICOUNT_W{1'b0}};
    match_below  = {ICOUNT_W{1'b0}};
    group_below  = {ICOUNT_W{1'b0}};
    for (length = 1; length <= STRIDE; length = length + 1) begin
      if (count_hit_reg[length-1]) begin
        match        = 1'b1;
        match_length = length[2:0];
        match_part   = part_slot[(length-1)*ICOUNT_W+:ICOUNT_W];
        match_below  = group_below;
      end
      group_below = group_below + full_slot[(length-1)*ICOUNT_W+:ICOUNT_W];
    end
  end

  wire [BEST_W-1:0] result_addr =
      {1'b0, count_rbase_reg} + {{(BEST_W - ICOUNT_W) {1'b0}}, match_below} +
      {{(BEST_W - ICOUNT_W) {1'b0}}, match_part};
  wire [BEST_W-1:0] child_addr =
      {1'b0, count_cbase_reg} + {{(BEST_W - ECOUNT_W) {1'b0}}, count_child_index_reg};

  wire family_v6 = count_lane_reg[FAMILY_BIT] == `RP_LKP_FAMILY_IPV6;
  wire last_level = (LEVEL >= V6_LAST) | (~family_v6 & (LEVEL >= V4_LAST));
  wire [`RP_LKP_PLEN_W-1:0] match_len = LEN_BASE + {5'd0, match_length};
  wire child_in_range;

  generate
    if (LEVEL < V6_LAST) begin : g_next
      assign child_in_range = child_addr < NEXT_LIMIT;
    end else begin : g_end
      // A child at the last level is an error whatever its address.
      // verilator lint_off UNUSEDSIGNAL
      wire unused_carry = child_addr[BEST_W-1];
      // verilator lint_on UNUSEDSIGNAL
      assign child_in_range = 1'b0;
    end
  endgenerate

  reg                       walk_reads;
  reg [`RP_LKP_TADDR_W-1:0] walk_addr;
  reg                       walk_error;
  reg [  `RP_LKP_ERR_W-1:0] walk_error_info;

  always @(*) begin
    walk_reads      = 1'b0;
    walk_addr       = count_addr_reg;
    walk_error      = count_error_reg;
    walk_error_info = count_error_info_reg;
    if (count_child_reg) begin
      if (last_level) begin
        walk_error      = 1'b1;
        walk_error_info = {`RP_LKP_ERR_DEPTH, LEVEL_ID, count_addr_reg};
      end else if (!child_in_range) begin
        walk_error      = 1'b1;
        walk_error_info = {`RP_LKP_ERR_RANGE, NEXT_ID, child_addr[`RP_LKP_TADDR_W-1:0]};
      end else begin
        walk_reads = 1'b1;
        walk_addr  = child_addr[`RP_LKP_TADDR_W-1:0];
      end
    end
  end

  reg                       walk_valid_reg;
  reg                       walk_cmd_reg;
  reg [   `RP_LKP_OP_W-1:0] walk_op_reg;
  reg [  `RP_LKP_RAM_W-1:0] walk_ram_reg;
  reg [`RP_LKP_TADDR_W-1:0] walk_addr_reg;
  reg                       walk_reads_reg;
  reg [         LANE_W-1:0] walk_lane_reg;
  reg                       walk_best_valid_reg;
  reg [         BEST_W-1:0] walk_best_addr_reg;
  reg [ `RP_LKP_PLEN_W-1:0] walk_best_len_reg;
  reg                       walk_error_reg;
  reg [  `RP_LKP_ERR_W-1:0] walk_error_info_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_valid_reg <= 1'b0;
    end else begin
      walk_valid_reg <= count_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (count_valid_reg) begin
      walk_cmd_reg <= count_cmd_reg;
      walk_op_reg <= count_op_reg;
      walk_ram_reg <= count_ram_reg;
      walk_addr_reg <= walk_addr;
      walk_reads_reg <= walk_reads;
      walk_lane_reg <= count_lane_reg;
      walk_best_valid_reg <= count_best_valid_reg | match;
      walk_best_addr_reg <= match ? result_addr : count_best_addr_reg;
      walk_best_len_reg <= match ? match_len : count_best_len_reg;
      walk_error_reg <= walk_error;
      walk_error_info_reg <= walk_error_info;
    end
  end

  assign m_valid      = walk_valid_reg;
  assign m_cmd        = walk_cmd_reg;
  assign m_op         = walk_op_reg;
  assign m_ram        = walk_ram_reg;
  assign m_addr       = walk_addr_reg;
  assign m_reads      = walk_reads_reg;
  assign m_lane       = walk_lane_reg;
  assign m_best_valid = walk_best_valid_reg;
  assign m_best_addr  = walk_best_addr_reg;
  assign m_best_len   = walk_best_len_reg;
  assign m_error      = walk_error_reg;
  assign m_error_info = walk_error_info_reg;

endmodule
