// ============================================================================
// rp_lkp_acl.v : ACL decision-tree walk and bucket delay line
// ============================================================================
`include "rp_lkp_defs.vh"

module rp_lkp_acl #(
    parameter ACL_LEVELS = 8,
    parameter [32*`RP_LKP_MAX_ACL-1:0] ACL_DEPTHS = {
      32'd2560, 32'd1024, 32'd1024, 32'd1024, 32'd1024, 32'd512, 32'd256, 32'd64
    },
    parameter DELAY = 8
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // Slot from the head
    input  wire                        s_valid,
    input  wire                        s_cmd,
    input  wire [    `RP_LKP_OP_W-1:0] s_op,
    input  wire [   `RP_LKP_RAM_W-1:0] s_ram,
    input  wire [ `RP_LKP_TADDR_W-1:0] s_addr,
    input  wire [  `RP_LKP_SLOT_W-1:0] s_data,
    input  wire [  `RP_LKP_AKEY_W-1:0] s_key,
    input  wire                        s_bank,
    input  wire                        s_root_valid,
    input  wire [ `RP_LKP_TADDR_W-1:0] s_root_addr,
    input  wire [`RP_LKP_ACTION_W-1:0] s_default,
    // Bucket to the rule compare
    output wire                        m_valid,
    output wire                        m_cmd,
    output wire [    `RP_LKP_OP_W-1:0] m_op,
    output wire [   `RP_LKP_RAM_W-1:0] m_ram,
    output wire [ `RP_LKP_TADDR_W-1:0] m_addr,
    output wire [  `RP_LKP_SLOT_W-1:0] m_data,
    output wire [  `RP_LKP_AKEY_W-1:0] m_key,
    output wire                        m_bank,
    output wire                        m_hit,
    output wire [ `RP_LKP_TADDR_W-1:0] m_bucket,
    output wire [`RP_LKP_ACTION_W-1:0] m_default,
    output wire                        m_error,
    output wire [   `RP_LKP_ERR_W-1:0] m_error_info,
    // Bubble read data
    output wire                        read_valid,
    output wire [ `RP_LKP_ANODE_W-1:0] read_data
);

  // verilog_format: off
  localparam SLOT_W    = `RP_LKP_SLOT_W;
  localparam KEY_W     = `RP_LKP_AKEY_W;
  localparam ACTION_W  = `RP_LKP_ACTION_W;
  localparam ADDR_W    = `RP_LKP_TADDR_W;
  localparam OP_W      = `RP_LKP_OP_W;
  localparam RAM_W     = `RP_LKP_RAM_W;
  localparam ERR_W     = `RP_LKP_ERR_W;
  localparam NODE_W    = `RP_LKP_ANODE_W;
  localparam LOOKUP_W  = KEY_W + ACTION_W;
  localparam STATES    = ACL_LEVELS + DELAY + 1;
  // verilog_format: on

  // ==========================================================================
  // Walk state per stage boundary
  // ==========================================================================
  // Index 0 is the slot from the head, index k the slot entering level k, and
  // the indexes past ACL_LEVELS are the delay line. A lookup carries its key
  // and default action in the payload, where a bubble carries its data.
  wire [       STATES-1:0] state_valid;
  wire [       STATES-1:0] state_cmd;
  wire [  STATES*OP_W-1:0] state_op;
  wire [ STATES*RAM_W-1:0] state_ram;
  wire [STATES*ADDR_W-1:0] state_addr;
  wire [STATES*SLOT_W-1:0] state_payload;
  wire [       STATES-1:0] state_bank;
  wire [       STATES-1:0] state_read;
  wire [       STATES-1:0] state_hit;
  wire [       STATES-1:0] state_error;
  wire [ STATES*ERR_W-1:0] state_error_info;

  // ==========================================================================
  // Walk entry
  // ==========================================================================
  assign state_valid[0] = s_valid;
  assign state_cmd[0] = s_cmd;
  assign state_op[0+:OP_W] = s_op;
  assign state_ram[0+:RAM_W] = s_ram;
  assign state_addr[0+:ADDR_W] = s_cmd ? s_addr : s_root_addr;
  assign state_payload[0+:SLOT_W] = s_cmd ? s_data :
      {{(SLOT_W - LOOKUP_W) {1'b0}}, s_default, s_key};
  assign state_bank[0] = s_bank;
  assign state_read[0] = ~s_cmd & s_root_valid;
  assign state_hit[0] = 1'b0;
  assign state_error[0] = 1'b0;
  assign state_error_info[0+:ERR_W] = {ERR_W{1'b0}};

  // ==========================================================================
  // Tree levels
  // ==========================================================================
  wire [       ACL_LEVELS-1:0] ram_enable;
  wire [       ACL_LEVELS-1:0] ram_write;
  wire [       ACL_LEVELS-1:0] level_read_start;
  wire [ACL_LEVELS*NODE_W-1:0] level_read_data;

  genvar k;
  generate
    for (k = 0; k < ACL_LEVELS; k = k + 1) begin : g_level
      localparam LAST = (k == ACL_LEVELS - 1);
      localparam NEXT_INDEX = LAST ? k : k + 1;

      rp_lkp_acl_level #(
          .LEVEL     (k),
          .DEPTH     (ACL_DEPTHS[32*k+:32]),
          .NEXT_DEPTH(ACL_DEPTHS[32*NEXT_INDEX+:32]),
          .LAST      (LAST)
      ) u_level (
          .clk         (clk),
          .rst_n       (rst_n),
          .s_valid     (state_valid[k]),
          .s_cmd       (state_cmd[k]),
          .s_op        (state_op[k*OP_W+:OP_W]),
          .s_ram       (state_ram[k*RAM_W+:RAM_W]),
          .s_addr      (state_addr[k*ADDR_W+:ADDR_W]),
          .s_payload   (state_payload[k*SLOT_W+:SLOT_W]),
          .s_bank      (state_bank[k]),
          .s_read      (state_read[k]),
          .s_hit       (state_hit[k]),
          .s_error     (state_error[k]),
          .s_error_info(state_error_info[k*ERR_W+:ERR_W]),
          .m_valid     (state_valid[k+1]),
          .m_cmd       (state_cmd[k+1]),
          .m_op        (state_op[(k+1)*OP_W+:OP_W]),
          .m_ram       (state_ram[(k+1)*RAM_W+:RAM_W]),
          .m_addr      (state_addr[(k+1)*ADDR_W+:ADDR_W]),
          .m_payload   (state_payload[(k+1)*SLOT_W+:SLOT_W]),
          .m_bank      (state_bank[k+1]),
          .m_read      (state_read[k+1]),
          .m_hit       (state_hit[k+1]),
          .m_error     (state_error[k+1]),
          .m_error_info(state_error_info[(k+1)*ERR_W+:ERR_W]),
          .ram_enable  (ram_enable[k]),
          .ram_write   (ram_write[k]),
          .read_start  (level_read_start[k]),
          .read_data   (level_read_data[k*NODE_W+:NODE_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Delay line
  // ==========================================================================
  genvar d;
  generate
    for (d = ACL_LEVELS; d < STATES - 1; d = d + 1) begin : g_delay
      reg              delay_valid_reg;
      reg              delay_cmd_reg;
      reg [  OP_W-1:0] delay_op_reg;
      reg [ RAM_W-1:0] delay_ram_reg;
      reg [ADDR_W-1:0] delay_addr_reg;
      reg [SLOT_W-1:0] delay_payload_reg;
      reg              delay_bank_reg;
      reg              delay_hit_reg;
      reg              delay_error_reg;
      reg [ ERR_W-1:0] delay_error_info_reg;

      always @(posedge clk)
        if (!rst_n) delay_valid_reg <= 1'b0;
        else if (state_valid[d] | delay_valid_reg) delay_valid_reg <= state_valid[d];

      always @(posedge clk)
        if (state_valid[d]) begin
          delay_cmd_reg        <= state_cmd[d];
          delay_op_reg         <= state_op[d*OP_W+:OP_W];
          delay_ram_reg        <= state_ram[d*RAM_W+:RAM_W];
          delay_addr_reg       <= state_addr[d*ADDR_W+:ADDR_W];
          delay_payload_reg    <= state_payload[d*SLOT_W+:SLOT_W];
          delay_bank_reg       <= state_bank[d];
          delay_hit_reg        <= state_hit[d];
          delay_error_reg      <= state_error[d];
          delay_error_info_reg <= state_error_info[d*ERR_W+:ERR_W];
        end

      assign state_valid[d+1] = delay_valid_reg;
      assign state_cmd[d+1] = delay_cmd_reg;
      assign state_op[(d+1)*OP_W+:OP_W] = delay_op_reg;
      assign state_ram[(d+1)*RAM_W+:RAM_W] = delay_ram_reg;
      assign state_addr[(d+1)*ADDR_W+:ADDR_W] = delay_addr_reg;
      assign state_payload[(d+1)*SLOT_W+:SLOT_W] = delay_payload_reg;
      assign state_bank[d+1] = delay_bank_reg;
      assign state_read[d+1] = 1'b0;
      assign state_hit[d+1] = delay_hit_reg;
      assign state_error[d+1] = delay_error_reg;
      assign state_error_info[(d+1)*ERR_W+:ERR_W] = delay_error_info_reg;
    end
  endgenerate

  // ==========================================================================
  // Bucket output
  // ==========================================================================
  localparam LAST_STATE = STATES - 1;

  assign m_valid      = state_valid[LAST_STATE];
  assign m_cmd        = state_cmd[LAST_STATE];
  assign m_op         = state_op[LAST_STATE*OP_W+:OP_W];
  assign m_ram        = state_ram[LAST_STATE*RAM_W+:RAM_W];
  assign m_addr       = state_addr[LAST_STATE*ADDR_W+:ADDR_W];
  assign m_data       = state_payload[LAST_STATE*SLOT_W+:SLOT_W];
  assign m_key        = state_payload[LAST_STATE*SLOT_W+:KEY_W];
  assign m_default    = state_payload[LAST_STATE*SLOT_W+KEY_W+:ACTION_W];
  assign m_bank       = state_bank[LAST_STATE];
  assign m_hit        = state_hit[LAST_STATE];
  assign m_bucket     = state_addr[LAST_STATE*ADDR_W+:ADDR_W];
  assign m_error      = state_error[LAST_STATE];
  assign m_error_info = state_error_info[LAST_STATE*ERR_W+:ERR_W];

  // ==========================================================================
  // Read data
  // ==========================================================================
  reg                  read_valid_reg;
  reg [ACL_LEVELS-1:0] read_select_reg;

  always @(posedge clk)
    if (!rst_n) read_valid_reg <= 1'b0;
    else if (|level_read_start | read_valid_reg) read_valid_reg <= |level_read_start;

  always @(posedge clk) if (|level_read_start) read_select_reg <= level_read_start;

  // The select comes from a flop and the data from the RAM output flops.
  // Only one READ is in flight at a time, so the select is one-hot.
  reg [NODE_W-1:0] read_word;
  reg [NODE_W-1:0] level_word;
  integer level;
  always @(*) begin
    read_word = {NODE_W{1'b0}};
    for (level = 0; level < ACL_LEVELS; level = level + 1) begin
      level_word = level_read_data[level*NODE_W+:NODE_W];
      read_word  = read_word | ({NODE_W{read_select_reg[level]}} & level_word);
    end
  end

  assign read_valid = read_valid_reg;
  assign read_data  = read_word;

  // ==========================================================================
  // Unused
  // ==========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // The walk flag is always clear past the last level. The RAM enables are
  // gathered for the checkers.
  wire unused_read = ^{state_read[STATES-1:ACL_LEVELS], ram_enable, ram_write};
  // verilator lint_on UNUSEDSIGNAL

endmodule
