// ============================================================================
// rp_lkp_trie.v : route walk over the trie levels
// ============================================================================
`include "rp_lkp_defs.vh"

module rp_lkp_trie #(
    parameter TRIE_LEVELS = 11,
    parameter [32*`RP_LKP_MAX_TRIE-1:0] TRIE_DEPTHS = {
      32'd1280,
      32'd1024,
      32'd1280,
      32'd512,
      32'd256,
      32'd7168,
      32'd2560,
      32'd768,
      32'd256,
      32'd128,
      32'd64
    },
    parameter RESULT_DEPTH = 28672
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Slot from the head
    input  wire                       s_valid,
    input  wire                       s_cmd,
    input  wire [   `RP_LKP_OP_W-1:0] s_op,
    input  wire [  `RP_LKP_RAM_W-1:0] s_ram,
    input  wire [`RP_LKP_TADDR_W-1:0] s_addr,
    input  wire [`RP_LKP_TNODE_W-1:0] s_data,
    input  wire [  `RP_LKP_TAG_W-1:0] s_tag,
    input  wire [  `RP_LKP_SEQ_W-1:0] s_seq,
    input  wire                       s_family,
    // verilator lint_off UNUSEDSIGNAL
    // Bits 61:32 sit below the IPv6 walk key and above the IPv4 address.
    input  wire [ `RP_LKP_ADDR_W-1:0] s_dst,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                       s_root_valid,
    input  wire [`RP_LKP_TADDR_W-1:0] s_root_addr,
    input  wire                       s_default_valid,
    input  wire [`RP_LKP_RDATA_W-1:0] s_default_data,
    // Route result to the join
    output wire                       m_valid,
    output wire                       m_cmd,
    output wire [   `RP_LKP_OP_W-1:0] m_op,
    output wire [  `RP_LKP_TAG_W-1:0] m_tag,
    output wire [  `RP_LKP_SEQ_W-1:0] m_seq,
    output wire                       m_hit,
    output wire [ `RP_LKP_PLEN_W-1:0] m_len,
    output wire [`RP_LKP_RDATA_W-1:0] m_data,
    output wire                       m_error,
    output wire [  `RP_LKP_ERR_W-1:0] m_error_info,
    // Read capture
    output wire                       read_valid,
    output wire [`RP_LKP_TNODE_W-1:0] read_data
);

  // ==========================================================================
  // Geometry
  // ==========================================================================
  // verilog_format: off
  localparam LEVELS        = TRIE_LEVELS;
  localparam V4_LAST       = (TRIE_LEVELS - 1 < `RP_LKP_IPV4_LEVELS - 1) ?
                             TRIE_LEVELS - 1 : `RP_LKP_IPV4_LEVELS - 1;
  localparam V6_LAST       = TRIE_LEVELS - 1;
  localparam LANE_W        = `RP_LKP_TNODE_W;
  localparam OP_W          = `RP_LKP_OP_W;
  localparam RAM_W         = `RP_LKP_RAM_W;
  localparam TADDR_W       = `RP_LKP_TADDR_W;
  localparam BEST_W        = `RP_LKP_TADDR_W + 1;
  localparam PLEN_W        = `RP_LKP_PLEN_W;
  localparam RDATA_W       = `RP_LKP_RDATA_W;
  localparam ERR_W         = `RP_LKP_ERR_W;
  localparam RESULT_ADDR_W = $clog2(RESULT_DEPTH);
  localparam [BEST_W-1:0] RESULT_LIMIT = RESULT_DEPTH;
  localparam [BEST_W-1:0] ROOT_LIMIT   = TRIE_DEPTHS[BEST_W-1:0];
  localparam [32*(`RP_LKP_MAX_TRIE+1)-1:0] DEPTHS = {32'd0, TRIE_DEPTHS};
  // verilog_format: on

  // Lookup fields in the lane, which a bubble fills with its data
  // verilog_format: off
  localparam FAMILY_BIT    = `RP_LKP_WALK_W;
  localparam DEFAULT_LSB   = FAMILY_BIT + 1;
  localparam DEFAULT_BIT   = DEFAULT_LSB + RDATA_W;
  localparam TAG_LSB       = DEFAULT_BIT + 1;
  localparam SEQ_LSB       = TAG_LSB + `RP_LKP_TAG_W;
  localparam LANE_USED     = SEQ_LSB + `RP_LKP_SEQ_W;
  // verilog_format: on

  // ==========================================================================
  // Slot entry
  // ==========================================================================
  wire [`RP_LKP_WALK_W-1:0] walk_key =
      (s_family == `RP_LKP_FAMILY_IPV6) ?
      s_dst[`RP_LKP_ADDR_W-1-:`RP_LKP_WALK_W] :
      {s_dst[31:0], {(`RP_LKP_WALK_W - 32) {1'b0}}};

  wire [LANE_W-1:0] lookup_lane = {
    {(LANE_W - LANE_USED) {1'b0}}, s_seq, s_tag, s_default_valid, s_default_data, s_family, walk_key
  };

  wire root_walk = s_valid & ~s_cmd & s_root_valid;
  wire root_in_range = {1'b0, s_root_addr} < ROOT_LIMIT;

  // Level k reads its slot from index k, and the result stage from LEVELS
  wire [LEVELS:0] stage_valid;
  wire [LEVELS:0] stage_cmd;
  wire [(LEVELS+1)*OP_W-1:0] stage_op;
  wire [(LEVELS+1)*RAM_W-1:0] stage_ram;
  wire [(LEVELS+1)*TADDR_W-1:0] stage_addr;
  wire [LEVELS:0] stage_reads;
  wire [(LEVELS+1)*LANE_W-1:0] stage_lane;
  wire [LEVELS:0] stage_best_valid;
  wire [(LEVELS+1)*BEST_W-1:0] stage_best_addr;
  wire [(LEVELS+1)*PLEN_W-1:0] stage_best_len;
  wire [LEVELS:0] stage_error;
  wire [(LEVELS+1)*ERR_W-1:0] stage_error_info;

  assign stage_valid[0]             = s_valid;
  assign stage_cmd[0]               = s_cmd;
  assign stage_op[0+:OP_W]          = s_op;
  assign stage_ram[0+:RAM_W]        = s_ram;
  assign stage_addr[0+:TADDR_W]     = s_cmd ? s_addr : s_root_addr;
  assign stage_reads[0]             = root_walk & root_in_range;
  assign stage_lane[0+:LANE_W]      = s_cmd ? s_data : lookup_lane;
  assign stage_best_valid[0]        = 1'b0;
  assign stage_best_addr[0+:BEST_W] = {BEST_W{1'b0}};
  assign stage_best_len[0+:PLEN_W]  = {PLEN_W{1'b0}};
  assign stage_error[0]             = root_walk & ~root_in_range;
  assign stage_error_info[0+:ERR_W] = {`RP_LKP_ERR_RANGE, 4'd0, s_root_addr};

  // RAM requests per level, with the result RAM at index LEVELS
  wire [             LEVELS:0] ram_lookup;
  wire [             LEVELS:0] ram_write;
  wire [             LEVELS:0] ram_read;

  wire [             LEVELS:0] level_read_valid;
  wire [(LEVELS+1)*LANE_W-1:0] level_read_data;

  // ==========================================================================
  // Levels
  // ==========================================================================
  genvar k;
  generate
    for (k = 0; k < LEVELS; k = k + 1) begin : g_level
      rp_lkp_trie_level #(
          .LEVEL     (k),
          .DEPTH     (TRIE_DEPTHS[32*k+:32]),
          .NEXT_DEPTH(DEPTHS[32*(k+1)+:32]),
          .V4_LAST   (V4_LAST),
          .V6_LAST   (V6_LAST)
      ) u_level (
          .clk         (clk),
          .rst_n       (rst_n),
          .s_valid     (stage_valid[k]),
          .s_cmd       (stage_cmd[k]),
          .s_op        (stage_op[k*OP_W+:OP_W]),
          .s_ram       (stage_ram[k*RAM_W+:RAM_W]),
          .s_addr      (stage_addr[k*TADDR_W+:TADDR_W]),
          .s_reads     (stage_reads[k]),
          .s_lane      (stage_lane[k*LANE_W+:LANE_W]),
          .s_best_valid(stage_best_valid[k]),
          .s_best_addr (stage_best_addr[k*BEST_W+:BEST_W]),
          .s_best_len  (stage_best_len[k*PLEN_W+:PLEN_W]),
          .s_error     (stage_error[k]),
          .s_error_info(stage_error_info[k*ERR_W+:ERR_W]),
          .m_valid     (stage_valid[k+1]),
          .m_cmd       (stage_cmd[k+1]),
          .m_op        (stage_op[(k+1)*OP_W+:OP_W]),
          .m_ram       (stage_ram[(k+1)*RAM_W+:RAM_W]),
          .m_addr      (stage_addr[(k+1)*TADDR_W+:TADDR_W]),
          .m_reads     (stage_reads[k+1]),
          .m_lane      (stage_lane[(k+1)*LANE_W+:LANE_W]),
          .m_best_valid(stage_best_valid[k+1]),
          .m_best_addr (stage_best_addr[(k+1)*BEST_W+:BEST_W]),
          .m_best_len  (stage_best_len[(k+1)*PLEN_W+:PLEN_W]),
          .m_error     (stage_error[k+1]),
          .m_error_info(stage_error_info[(k+1)*ERR_W+:ERR_W]),
          .ram_lookup  (ram_lookup[k]),
          .ram_write   (ram_write[k]),
          .ram_read    (ram_read[k]),
          .read_valid  (level_read_valid[k]),
          .read_data   (level_read_data[k*LANE_W+:LANE_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Result RAM access
  // ==========================================================================
  wire end_valid = stage_valid[LEVELS];
  wire end_cmd = stage_cmd[LEVELS];
  wire [OP_W-1:0] end_op = stage_op[LEVELS*OP_W+:OP_W];
  wire [RAM_W-1:0] end_ram = stage_ram[LEVELS*RAM_W+:RAM_W];
  wire [TADDR_W-1:0] end_addr = stage_addr[LEVELS*TADDR_W+:TADDR_W];
  wire [LANE_W-1:0] end_lane = stage_lane[LEVELS*LANE_W+:LANE_W];
  wire end_best_valid = stage_best_valid[LEVELS];
  wire [BEST_W-1:0] end_best_addr = stage_best_addr[LEVELS*BEST_W+:BEST_W];
  wire [PLEN_W-1:0] end_best_len = stage_best_len[LEVELS*PLEN_W+:PLEN_W];
  wire end_error = stage_error[LEVELS];
  wire [ERR_W-1:0] end_error_info = stage_error_info[LEVELS*ERR_W+:ERR_W];

  wire end_match = end_valid & ~end_cmd & ~end_error & end_best_valid;
  wire end_in_range = end_best_addr < RESULT_LIMIT;
  wire end_bubble = end_valid & end_cmd & (end_ram == `RP_LKP_RAM_RESULT);
  wire [RESULT_ADDR_W-1:0] end_ram_addr =
      end_cmd ? end_addr[RESULT_ADDR_W-1:0] : end_best_addr[RESULT_ADDR_W-1:0];
  wire [RDATA_W-1:0] route_word;

  // The last level never passes on a walk that still reads, and a bubble
  // address is checked against RESULT_DEPTH before it is queued.
  // verilator lint_off UNUSEDSIGNAL
  wire unused_end = stage_reads[LEVELS] | (|end_addr[TADDR_W-1:RESULT_ADDR_W]);
  // verilator lint_on UNUSEDSIGNAL

  assign ram_lookup[LEVELS] = end_match & end_in_range;
  assign ram_write[LEVELS]  = end_bubble & (end_op == `RP_LKP_OP_WRITE);
  assign ram_read[LEVELS]   = end_bubble & (end_op == `RP_LKP_OP_READ);

  rp_ram_sp #(
      .DEPTH(RESULT_DEPTH),
      .WIDTH(RDATA_W)
  ) u_result_ram (
      .clk  (clk),
      .ce   (ram_lookup[LEVELS] | ram_write[LEVELS] | ram_read[LEVELS]),
      .we   (ram_write[LEVELS]),
      .addr (end_ram_addr),
      .wdata(end_lane[RDATA_W-1:0]),
      .rdata(route_word)
  );

  reg                     finish_valid_reg;
  reg                     finish_cmd_reg;
  reg [         OP_W-1:0] finish_op_reg;
  reg                     finish_read_reg;
  reg                     finish_match_reg;
  reg [       PLEN_W-1:0] finish_len_reg;
  reg                     finish_error_reg;
  reg [        ERR_W-1:0] finish_error_info_reg;
  reg                     finish_default_valid_reg;
  reg [      RDATA_W-1:0] finish_default_data_reg;
  reg [`RP_LKP_TAG_W-1:0] finish_tag_reg;
  reg [`RP_LKP_SEQ_W-1:0] finish_seq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      finish_valid_reg <= 1'b0;
    end else begin
      finish_valid_reg <= end_valid;
    end
  end

  always @(posedge clk) begin
    if (end_valid) begin
      finish_cmd_reg <= end_cmd;
      finish_op_reg <= end_op;
      finish_read_reg <= ram_read[LEVELS];
      finish_match_reg <= end_match & end_in_range;
      finish_len_reg <= end_best_len;
      finish_error_reg <= ~end_cmd & (end_error | (end_match & ~end_in_range));
      finish_error_info_reg    <= (end_match & ~end_in_range) ?
          {`RP_LKP_ERR_RANGE, `RP_LKP_ERR_LEVEL_END, end_best_addr[TADDR_W-1:0]} :
          end_error_info;
      finish_default_valid_reg <= ~end_cmd & end_lane[DEFAULT_BIT];
      finish_default_data_reg <= end_lane[DEFAULT_LSB+:RDATA_W];
      finish_tag_reg <= end_cmd ? {`RP_LKP_TAG_W{1'b0}} : end_lane[TAG_LSB+:`RP_LKP_TAG_W];
      finish_seq_reg <= end_cmd ? {`RP_LKP_SEQ_W{1'b0}} : end_lane[SEQ_LSB+:`RP_LKP_SEQ_W];
    end
  end

  assign level_read_valid[LEVELS] = finish_valid_reg & finish_read_reg;
  assign level_read_data[LEVELS*LANE_W+:LANE_W] = {{(LANE_W - RDATA_W) {1'b0}}, route_word};

  // ==========================================================================
  // Route result
  // ==========================================================================
  reg               route_hit;
  reg [ PLEN_W-1:0] route_len;
  reg [RDATA_W-1:0] route_data;

  always @(*) begin
    route_hit  = 1'b0;
    route_len  = {PLEN_W{1'b0}};
    route_data = {RDATA_W{1'b0}};
    if (finish_error_reg) begin
      route_hit = 1'b0;
    end else if (finish_match_reg) begin
      route_hit  = 1'b1;
      route_len  = finish_len_reg;
      route_data = route_word;
    end else if (finish_default_valid_reg) begin
      route_hit  = 1'b1;
      route_data = finish_default_data_reg;
    end
  end

  reg                     out_valid_reg;
  reg                     out_cmd_reg;
  reg [         OP_W-1:0] out_op_reg;
  reg [`RP_LKP_TAG_W-1:0] out_tag_reg;
  reg [`RP_LKP_SEQ_W-1:0] out_seq_reg;
  reg                     out_hit_reg;
  reg [       PLEN_W-1:0] out_len_reg;
  reg [      RDATA_W-1:0] out_data_reg;
  reg                     out_error_reg;
  reg [        ERR_W-1:0] out_error_info_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= finish_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (finish_valid_reg) begin
      out_cmd_reg        <= finish_cmd_reg;
      out_op_reg         <= finish_op_reg;
      out_tag_reg        <= finish_tag_reg;
      out_seq_reg        <= finish_seq_reg;
      out_hit_reg        <= route_hit;
      out_len_reg        <= route_len;
      out_data_reg       <= route_data;
      out_error_reg      <= finish_error_reg;
      out_error_info_reg <= finish_error_reg ? finish_error_info_reg : {ERR_W{1'b0}};
    end
  end

  assign m_valid      = out_valid_reg;
  assign m_cmd        = out_cmd_reg;
  assign m_op         = out_op_reg;
  assign m_tag        = out_tag_reg;
  assign m_seq        = out_seq_reg;
  assign m_hit        = out_hit_reg;
  assign m_len        = out_len_reg;
  assign m_data       = out_data_reg;
  assign m_error      = out_error_reg;
  assign m_error_info = out_error_info_reg;

  // ==========================================================================
  // Read capture
  // ==========================================================================
  // The word goes out from the RAM outputs in the cycle after the access, so
  // a later READ in another walk unit is never overtaken. Two READs in one
  // cycle leave RDATA undefined, and the lower level is picked.
  reg     [  LEVELS:0] read_pick;
  reg     [LANE_W-1:0] read_word;
  integer              pick;
  integer              source;

  always @(*) begin
    read_pick = {(LEVELS + 1) {1'b0}};
    for (pick = LEVELS; pick >= 0; pick = pick - 1) begin
      if (level_read_valid[pick]) begin
        read_pick       = {(LEVELS + 1) {1'b0}};
        read_pick[pick] = 1'b1;
      end
    end
  end

  always @(*) begin
    read_word = {LANE_W{1'b0}};
    for (source = 0; source <= LEVELS; source = source + 1) begin
      read_word = read_word |
          ({LANE_W{read_pick[source]}} & level_read_data[source*LANE_W+:LANE_W]);
    end
  end

  assign read_valid = |level_read_valid;
  assign read_data  = read_word;

endmodule
