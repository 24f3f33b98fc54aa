// ============================================================================
// rp_lkp_defs.vh : lookup block field widths and word formats
// ============================================================================
`ifndef RP_LKP_DEFS_VH
// verilog_format: off
`define RP_LKP_DEFS_VH
// verilog_format: on

// ----------------------------------------------------------------------------
// Key fields
// ----------------------------------------------------------------------------
// verilog_format: off
`define RP_LKP_TAG_W          16
`define RP_LKP_VRF_W          4
`define RP_LKP_ADDR_W         128
`define RP_LKP_PROTO_W        8
`define RP_LKP_L4PORT_W       16
`define RP_LKP_DSCP_W         6
`define RP_LKP_FLAGS_W        8
`define RP_LKP_INPORT_W       5
`define RP_LKP_FAMILY_IPV4    1'b0
`define RP_LKP_FAMILY_IPV6    1'b1
// verilog_format: on

// ----------------------------------------------------------------------------
// ACL key, LSB first
// ----------------------------------------------------------------------------
// verilog_format: off
`define RP_LKP_AK_INPORT_LSB  0
`define RP_LKP_AK_FLAGS_LSB   5
`define RP_LKP_AK_DSCP_LSB    13
`define RP_LKP_AK_L4V_LSB     19
`define RP_LKP_AK_DPORT_LSB   20
`define RP_LKP_AK_SPORT_LSB   36
`define RP_LKP_AK_PROTO_LSB   52
`define RP_LKP_AK_DST_LSB     60
`define RP_LKP_AK_SRC_LSB     188
`define RP_LKP_AK_FAMILY_LSB  316
`define RP_LKP_AKEY_W         317
// verilog_format: on

// ----------------------------------------------------------------------------
// Result fields
// ----------------------------------------------------------------------------
// verilog_format: off
`define RP_LKP_PLEN_W         8
`define RP_LKP_RDATA_W        16
`define RP_LKP_RULE_W         12
`define RP_LKP_ACTION_W       16
`define RP_LKP_SEQ_W          8
`define RP_LKP_PRIO_W         16
// verilog_format: on

// ----------------------------------------------------------------------------
// Table addresses and trie geometry
// ----------------------------------------------------------------------------
// verilog_format: off
`define RP_LKP_TADDR_W        16
`define RP_LKP_STRIDE         6
`define RP_LKP_WALK_W         66
`define RP_LKP_IPV4_LEVELS    6
`define RP_LKP_IPV6_LEVELS    11
`define RP_LKP_MAX_TRIE       11
`define RP_LKP_MAX_ACL        8
`define RP_LKP_SLOTS          4
// verilog_format: on

// ----------------------------------------------------------------------------
// Trie node word, LSB first
// ----------------------------------------------------------------------------
// verilog_format: off
`define RP_LKP_TN_RBASE_LSB   0
`define RP_LKP_TN_CBASE_LSB   16
`define RP_LKP_TN_IBM_LSB     32
`define RP_LKP_TN_IBM_W       126
`define RP_LKP_TN_EBM_LSB     158
`define RP_LKP_TN_EBM_W       64
`define RP_LKP_TNODE_W        222
// verilog_format: on

// ----------------------------------------------------------------------------
// ACL node word, LSB first
// ----------------------------------------------------------------------------
// verilog_format: off
`define RP_LKP_AN_KIND_LSB    0
`define RP_LKP_AN_KIND_W      2
`define RP_LKP_AN_ADDR_LSB    2
`define RP_LKP_AN_OFFSET_LSB  18
`define RP_LKP_AN_OFFSET_W    9
`define RP_LKP_AN_WIDTH_LSB   27
`define RP_LKP_AN_WIDTH_W     3
`define RP_LKP_ANODE_W        30
`define RP_LKP_KIND_EMPTY     2'd0
`define RP_LKP_KIND_BUCKET    2'd1
`define RP_LKP_KIND_CUT       2'd2
`define RP_LKP_CUT_MAX        6
// verilog_format: on

// ----------------------------------------------------------------------------
// Rule slot word, LSB first
// ----------------------------------------------------------------------------
// verilog_format: off
`define RP_LKP_SL_LIVE_LSB    0
`define RP_LKP_SL_FAMILY_LSB  2
`define RP_LKP_SL_L4REQ_LSB   3
`define RP_LKP_SL_SLEN_LSB    4
`define RP_LKP_SL_DLEN_LSB    12
`define RP_LKP_SL_SRC_LSB     20
`define RP_LKP_SL_DST_LSB     148
`define RP_LKP_SL_PROTO_LSB   276
`define RP_LKP_SL_PMASK_LSB   284
`define RP_LKP_SL_SPLO_LSB    292
`define RP_LKP_SL_SPHI_LSB    308
`define RP_LKP_SL_DPLO_LSB    324
`define RP_LKP_SL_DPHI_LSB    340
`define RP_LKP_SL_DSCP_LSB    356
`define RP_LKP_SL_DMASK_LSB   362
`define RP_LKP_SL_FLAGS_LSB   368
`define RP_LKP_SL_FMASK_LSB   376
`define RP_LKP_SL_PORT_LSB    384
`define RP_LKP_SL_PTMASK_LSB  389
`define RP_LKP_SL_PRIO_LSB    394
`define RP_LKP_SL_RULE_LSB    410
`define RP_LKP_SL_ACTION_LSB  422
`define RP_LKP_SLOT_W         438
// verilog_format: on

// ----------------------------------------------------------------------------
// Commands
// ----------------------------------------------------------------------------
// verilog_format: off
`define RP_LKP_OP_W           2
`define RP_LKP_OP_WRITE       2'd0
`define RP_LKP_OP_READ        2'd1
`define RP_LKP_OP_COMMIT      2'd2
`define RP_LKP_RAM_W          5
`define RP_LKP_RAM_RESULT     5'h10
`define RP_LKP_RAM_SLOT0      5'h14
`define RP_LKP_RAM_ACL0       5'h18
`define RP_LKP_STAGE_WORDS    14
`define RP_LKP_STAGE_W        448
// verilog_format: on

// ----------------------------------------------------------------------------
// Structure errors
// ----------------------------------------------------------------------------
// verilog_format: off
`define RP_LKP_ERR_KIND_W     2
`define RP_LKP_ERR_RANGE      2'd0
`define RP_LKP_ERR_DEPTH      2'd1
`define RP_LKP_ERR_NODE       2'd2
`define RP_LKP_ERR_LEVEL_W    4
`define RP_LKP_ERR_LEVEL_END  4'hF
`define RP_LKP_ERR_ADDR_LSB   0
`define RP_LKP_ERR_LEVEL_LSB  16
`define RP_LKP_ERR_KIND_LSB   20
`define RP_LKP_ERR_W          22
// verilog_format: on

// ----------------------------------------------------------------------------
// Pipeline timing
// ----------------------------------------------------------------------------
// verilog_format: off
`define RP_LKP_HEAD_STAGES    2
`define RP_LKP_LEVEL_STAGES   3
`define RP_LKP_RESULT_STAGES  2
`define RP_LKP_RULE_STAGES    3
`define RP_LKP_OUT_STAGES     1
// verilog_format: on

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------
// verilog_format: off
`define RP_LKP_APB_ADDR_W     12
`define RP_LKP_APB_DATA_W     32
`define RP_LKP_ID_VALUE       32'h4C4B_0100
`define RP_LKP_REG_ID         12'h000
`define RP_LKP_REG_BUILD      12'h004
`define RP_LKP_REG_STATUS     12'h008
`define RP_LKP_REG_CMD        12'h00C
`define RP_LKP_REG_CMD_DONE   12'h010
`define RP_LKP_REG_STAGE      12'h040
`define RP_LKP_REG_RDATA      12'h080
`define RP_LKP_REG_RT_NODE    12'h100
`define RP_LKP_REG_RT_DEFAULT 12'h180
`define RP_LKP_REG_ACL_NODE   12'h200
`define RP_LKP_REG_ACL_DEFAULT 12'h208
`define RP_LKP_REG_LOOKUPS    12'h300
`define RP_LKP_REG_RT_MISSES  12'h304
`define RP_LKP_REG_ACL_HITS   12'h308
`define RP_LKP_REG_ERRORS     12'h30C
`define RP_LKP_REG_COMMANDS   12'h310
`define RP_LKP_REG_COMMITS    12'h314
`define RP_LKP_REG_ERR_INFO   12'h320
`define RP_LKP_REG_ERR_TAG    12'h324
// verilog_format: on

`endif
