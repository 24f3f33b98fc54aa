// ============================================================================
// rp_lkp.v : route and ACL lookup block top level
// ============================================================================
`include "rp_lkp_defs.vh"

module rp_lkp #(
    parameter VRFS = 16,
    parameter TRIE_LEVELS = 11,
    parameter ACL_LEVELS = 8,
    // Words per trie level RAM, 32 bits a level, level 0 lowest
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
    parameter RESULT_DEPTH = 28672,
    // Words per ACL level RAM, 32 bits a level, level 0 lowest
    parameter [32*`RP_LKP_MAX_ACL-1:0] ACL_DEPTHS = {
      32'd2560, 32'd1024, 32'd1024, 32'd1024, 32'd1024, 32'd512, 32'd256, 32'd64
    },
    parameter BUCKETS = 1024,
    parameter QUEUE_DEPTH = 4,
    parameter FORCE_WAIT = 16
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // Keys
    input  wire                          s_key_valid,
    output wire                          s_key_ready,
    input  wire [     `RP_LKP_TAG_W-1:0] s_key_tag,
    input  wire                          s_key_family,
    input  wire [     `RP_LKP_VRF_W-1:0] s_key_vrf,
    input  wire [    `RP_LKP_ADDR_W-1:0] s_key_src,
    input  wire [    `RP_LKP_ADDR_W-1:0] s_key_dst,
    input  wire [   `RP_LKP_PROTO_W-1:0] s_key_proto,
    input  wire [  `RP_LKP_L4PORT_W-1:0] s_key_sport,
    input  wire [  `RP_LKP_L4PORT_W-1:0] s_key_dport,
    input  wire                          s_key_l4_valid,
    input  wire [    `RP_LKP_DSCP_W-1:0] s_key_dscp,
    input  wire [   `RP_LKP_FLAGS_W-1:0] s_key_flags,
    input  wire [  `RP_LKP_INPORT_W-1:0] s_key_port,
    // Results
    output wire                          m_result_valid,
    input  wire                          m_result_ready,
    output wire [     `RP_LKP_TAG_W-1:0] m_result_tag,
    output wire                          m_result_route_hit,
    output wire [    `RP_LKP_PLEN_W-1:0] m_result_route_len,
    output wire [   `RP_LKP_RDATA_W-1:0] m_result_route_data,
    output wire                          m_result_acl_hit,
    output wire [    `RP_LKP_RULE_W-1:0] m_result_acl_rule,
    output wire [  `RP_LKP_ACTION_W-1:0] m_result_acl_action,
    output wire                          m_result_error,
    output wire [     `RP_LKP_SEQ_W-1:0] m_result_seq,
    // Register bus
    input  wire                          s_apb_psel,
    input  wire                          s_apb_penable,
    input  wire                          s_apb_pwrite,
    input  wire [`RP_LKP_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`RP_LKP_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                   3:0] s_apb_pstrb,
    input  wire [                   2:0] s_apb_pprot,
    output wire [`RP_LKP_APB_DATA_W-1:0] s_apb_prdata,
    output wire                          s_apb_pready,
    output wire                          s_apb_pslverr
);

  // ==========================================================================
  // Pipeline timing
  // ==========================================================================
  // verilog_format: off
  localparam TRIE_STAGES = TRIE_LEVELS * `RP_LKP_LEVEL_STAGES + `RP_LKP_RESULT_STAGES;
  localparam ACL_STAGES  = ACL_LEVELS * `RP_LKP_LEVEL_STAGES;
  localparam ACL_DELAY   = TRIE_STAGES - ACL_STAGES - `RP_LKP_RULE_STAGES;
  localparam LATENCY     = `RP_LKP_HEAD_STAGES + TRIE_STAGES + `RP_LKP_OUT_STAGES;
  localparam FIFO_DEPTH  = LATENCY + 4;
  // verilog_format: on

  // ==========================================================================
  // Channels
  // ==========================================================================
  // Command queue head to the head slot
  wire                             cmd_valid;
  wire                             cmd_launch;
  wire [         `RP_LKP_OP_W-1:0] cmd_op;
  wire [        `RP_LKP_RAM_W-1:0] cmd_ram;
  wire [      `RP_LKP_TADDR_W-1:0] cmd_addr;
  wire [       `RP_LKP_SLOT_W-1:0] cmd_data;
  wire                             commit_queued;

  // Head slot to the route walk
  wire                             trie_valid;
  wire                             trie_cmd;
  wire [         `RP_LKP_OP_W-1:0] trie_op;
  wire [        `RP_LKP_RAM_W-1:0] trie_ram;
  wire [      `RP_LKP_TADDR_W-1:0] trie_addr;
  wire [      `RP_LKP_TNODE_W-1:0] trie_data;
  wire [        `RP_LKP_TAG_W-1:0] trie_tag;
  wire [        `RP_LKP_SEQ_W-1:0] trie_seq;
  wire                             trie_family;
  wire [       `RP_LKP_ADDR_W-1:0] trie_dst;
  wire                             trie_root_valid;
  wire [      `RP_LKP_TADDR_W-1:0] trie_root_addr;
  wire                             trie_default_valid;
  wire [      `RP_LKP_RDATA_W-1:0] trie_default_data;

  // Head slot to the ACL walk
  wire                             acl_valid;
  wire                             acl_cmd;
  wire [         `RP_LKP_OP_W-1:0] acl_op;
  wire [        `RP_LKP_RAM_W-1:0] acl_ram;
  wire [      `RP_LKP_TADDR_W-1:0] acl_addr;
  wire [       `RP_LKP_SLOT_W-1:0] acl_data;
  wire [       `RP_LKP_AKEY_W-1:0] acl_key;
  wire                             acl_bank;
  wire                             acl_root_valid;
  wire [      `RP_LKP_TADDR_W-1:0] acl_root_addr;
  wire [     `RP_LKP_ACTION_W-1:0] acl_default;

  // ACL walk to the rule compare
  wire                             bucket_valid;
  wire                             bucket_cmd;
  wire [         `RP_LKP_OP_W-1:0] bucket_op;
  wire [        `RP_LKP_RAM_W-1:0] bucket_ram;
  wire [      `RP_LKP_TADDR_W-1:0] bucket_addr;
  wire [       `RP_LKP_SLOT_W-1:0] bucket_data;
  wire [       `RP_LKP_AKEY_W-1:0] bucket_key;
  wire                             bucket_bank;
  wire                             bucket_hit;
  wire [      `RP_LKP_TADDR_W-1:0] bucket_index;
  wire [     `RP_LKP_ACTION_W-1:0] bucket_default;
  wire                             bucket_error;
  wire [        `RP_LKP_ERR_W-1:0] bucket_error_info;

  // Route walk to the join
  wire                             route_valid;
  wire                             route_cmd;
  wire [         `RP_LKP_OP_W-1:0] route_op;
  wire [        `RP_LKP_TAG_W-1:0] route_tag;
  wire [        `RP_LKP_SEQ_W-1:0] route_seq;
  wire                             route_hit;
  wire [       `RP_LKP_PLEN_W-1:0] route_len;
  wire [      `RP_LKP_RDATA_W-1:0] route_data;
  wire                             route_error;
  wire [        `RP_LKP_ERR_W-1:0] route_error_info;

  // Rule compare to the join
  wire                             rule_valid;
  wire                             rule_cmd;
  wire                             rule_hit;
  wire [       `RP_LKP_RULE_W-1:0] rule_id;
  wire [     `RP_LKP_ACTION_W-1:0] rule_action;
  wire [     `RP_LKP_ACTION_W-1:0] rule_default;
  wire                             rule_error;
  wire [        `RP_LKP_ERR_W-1:0] rule_error_info;

  // Read capture
  wire                             trie_read_valid;
  wire [      `RP_LKP_TNODE_W-1:0] trie_read_data;
  wire                             acl_read_valid;
  wire [      `RP_LKP_ANODE_W-1:0] acl_read_data;
  wire                             rule_read_valid;
  wire [       `RP_LKP_SLOT_W-1:0] rule_read_data;

  // Join to the head and the command queue
  wire                             credit_return;
  wire                             cmd_done;

  // Register block to the command queue and staging buffer
  wire                             stage_we;
  wire [                      3:0] reg_wstrb;
  wire [                      3:0] reg_index;
  wire [   `RP_LKP_APB_DATA_W-1:0] reg_wdata;
  wire [   `RP_LKP_APB_DATA_W-1:0] stage_word;
  wire [   `RP_LKP_APB_DATA_W-1:0] read_word;
  wire                             push_valid;
  wire                             push_ready;
  wire [         `RP_LKP_OP_W-1:0] push_op;
  wire [        `RP_LKP_RAM_W-1:0] push_ram;
  wire [      `RP_LKP_TADDR_W-1:0] push_addr;
  wire [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  wire [                     31:0] done_count;

  // Register block to the root table
  wire                             root_ready;
  wire                             root_we;
  wire [                      6:0] root_sel;
  wire [   `RP_LKP_APB_DATA_W-1:0] root_rdata;

  // Status and events
  wire                             active_bank;
  wire [        `RP_LKP_SEQ_W-1:0] update_seq;
  wire                             evt_lookup;
  wire                             evt_command;
  wire                             evt_commit;
  wire                             evt_result;
  wire                             evt_route_miss;
  wire                             evt_acl_hit;
  wire                             evt_error;
  wire                             evt_error_side;
  wire [        `RP_LKP_ERR_W-1:0] evt_error_info;
  wire [        `RP_LKP_TAG_W-1:0] evt_error_tag;

  // ==========================================================================
  // Head slot
  // ==========================================================================
  rp_lkp_head #(
      .VRFS      (VRFS),
      .CREDITS   (FIFO_DEPTH),
      .FORCE_WAIT(FORCE_WAIT)
  ) u_head (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_key_valid         (s_key_valid),
      .s_key_ready         (s_key_ready),
      .s_key_tag           (s_key_tag),
      .s_key_family        (s_key_family),
      .s_key_vrf           (s_key_vrf),
      .s_key_src           (s_key_src),
      .s_key_dst           (s_key_dst),
      .s_key_proto         (s_key_proto),
      .s_key_sport         (s_key_sport),
      .s_key_dport         (s_key_dport),
      .s_key_l4_valid      (s_key_l4_valid),
      .s_key_dscp          (s_key_dscp),
      .s_key_flags         (s_key_flags),
      .s_key_port          (s_key_port),
      .cmd_valid           (cmd_valid),
      .cmd_launch          (cmd_launch),
      .cmd_op              (cmd_op),
      .cmd_ram             (cmd_ram),
      .cmd_addr            (cmd_addr),
      .cmd_data            (cmd_data),
      .commit_queued       (commit_queued),
      .credit_return       (credit_return),
      .root_ready          (root_ready),
      .root_we             (root_we),
      .root_sel            (root_sel),
      .root_wdata          (reg_wdata),
      .root_wstrb          (reg_wstrb),
      .root_rdata          (root_rdata),
      .m_trie_valid        (trie_valid),
      .m_trie_cmd          (trie_cmd),
      .m_trie_op           (trie_op),
      .m_trie_ram          (trie_ram),
      .m_trie_addr         (trie_addr),
      .m_trie_data         (trie_data),
      .m_trie_tag          (trie_tag),
      .m_trie_seq          (trie_seq),
      .m_trie_family       (trie_family),
      .m_trie_dst          (trie_dst),
      .m_trie_root_valid   (trie_root_valid),
      .m_trie_root_addr    (trie_root_addr),
      .m_trie_default_valid(trie_default_valid),
      .m_trie_default_data (trie_default_data),
      .m_acl_valid         (acl_valid),
      .m_acl_cmd           (acl_cmd),
      .m_acl_op            (acl_op),
      .m_acl_ram           (acl_ram),
      .m_acl_addr          (acl_addr),
      .m_acl_data          (acl_data),
      .m_acl_key           (acl_key),
      .m_acl_bank          (acl_bank),
      .m_acl_root_valid    (acl_root_valid),
      .m_acl_root_addr     (acl_root_addr),
      .m_acl_default       (acl_default),
      .active_bank         (active_bank),
      .update_seq          (update_seq),
      .evt_lookup          (evt_lookup),
      .evt_command         (evt_command),
      .evt_commit          (evt_commit)
  );

  // ==========================================================================
  // Route walk
  // ==========================================================================
  rp_lkp_trie #(
      .TRIE_LEVELS (TRIE_LEVELS),
      .TRIE_DEPTHS (TRIE_DEPTHS),
      .RESULT_DEPTH(RESULT_DEPTH)
  ) u_trie (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_valid        (trie_valid),
      .s_cmd          (trie_cmd),
      .s_op           (trie_op),
      .s_ram          (trie_ram),
      .s_addr         (trie_addr),
      .s_data         (trie_data),
      .s_tag          (trie_tag),
      .s_seq          (trie_seq),
      .s_family       (trie_family),
      .s_dst          (trie_dst),
      .s_root_valid   (trie_root_valid),
      .s_root_addr    (trie_root_addr),
      .s_default_valid(trie_default_valid),
      .s_default_data (trie_default_data),
      .m_valid        (route_valid),
      .m_cmd          (route_cmd),
      .m_op           (route_op),
      .m_tag          (route_tag),
      .m_seq          (route_seq),
      .m_hit          (route_hit),
      .m_len          (route_len),
      .m_data         (route_data),
      .m_error        (route_error),
      .m_error_info   (route_error_info),
      .read_valid     (trie_read_valid),
      .read_data      (trie_read_data)
  );

  // ==========================================================================
  // ACL walk and rule compare
  // ==========================================================================
  rp_lkp_acl #(
      .ACL_LEVELS(ACL_LEVELS),
      .ACL_DEPTHS(ACL_DEPTHS),
      .DELAY     (ACL_DELAY)
  ) u_acl (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (acl_valid),
      .s_cmd       (acl_cmd),
      .s_op        (acl_op),
      .s_ram       (acl_ram),
      .s_addr      (acl_addr),
      .s_data      (acl_data),
      .s_key       (acl_key),
      .s_bank      (acl_bank),
      .s_root_valid(acl_root_valid),
      .s_root_addr (acl_root_addr),
      .s_default   (acl_default),
      .m_valid     (bucket_valid),
      .m_cmd       (bucket_cmd),
      .m_op        (bucket_op),
      .m_ram       (bucket_ram),
      .m_addr      (bucket_addr),
      .m_data      (bucket_data),
      .m_key       (bucket_key),
      .m_bank      (bucket_bank),
      .m_hit       (bucket_hit),
      .m_bucket    (bucket_index),
      .m_default   (bucket_default),
      .m_error     (bucket_error),
      .m_error_info(bucket_error_info),
      .read_valid  (acl_read_valid),
      .read_data   (acl_read_data)
  );

  rp_lkp_rule #(
      .BUCKETS(BUCKETS)
  ) u_rule (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (bucket_valid),
      .s_cmd       (bucket_cmd),
      .s_op        (bucket_op),
      .s_ram       (bucket_ram),
      .s_addr      (bucket_addr),
      .s_data      (bucket_data),
      .s_key       (bucket_key),
      .s_bank      (bucket_bank),
      .s_hit       (bucket_hit),
      .s_bucket    (bucket_index),
      .s_default   (bucket_default),
      .s_error     (bucket_error),
      .s_error_info(bucket_error_info),
      .m_valid     (rule_valid),
      .m_cmd       (rule_cmd),
      .m_hit       (rule_hit),
      .m_rule      (rule_id),
      .m_action    (rule_action),
      .m_default   (rule_default),
      .m_error     (rule_error),
      .m_error_info(rule_error_info),
      .read_valid  (rule_read_valid),
      .read_data   (rule_read_data)
  );

  // ==========================================================================
  // Join and result FIFO
  // ==========================================================================
  rp_lkp_out #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_out (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_route_valid      (route_valid),
      .s_route_cmd        (route_cmd),
      .s_route_op         (route_op),
      .s_route_tag        (route_tag),
      .s_route_seq        (route_seq),
      .s_route_hit        (route_hit),
      .s_route_len        (route_len),
      .s_route_data       (route_data),
      .s_route_error      (route_error),
      .s_route_error_info (route_error_info),
      .s_acl_valid        (rule_valid),
      .s_acl_cmd          (rule_cmd),
      .s_acl_hit          (rule_hit),
      .s_acl_rule         (rule_id),
      .s_acl_action       (rule_action),
      .s_acl_default      (rule_default),
      .s_acl_error        (rule_error),
      .s_acl_error_info   (rule_error_info),
      .m_result_valid     (m_result_valid),
      .m_result_ready     (m_result_ready),
      .m_result_tag       (m_result_tag),
      .m_result_route_hit (m_result_route_hit),
      .m_result_route_len (m_result_route_len),
      .m_result_route_data(m_result_route_data),
      .m_result_acl_hit   (m_result_acl_hit),
      .m_result_acl_rule  (m_result_acl_rule),
      .m_result_acl_action(m_result_acl_action),
      .m_result_error     (m_result_error),
      .m_result_seq       (m_result_seq),
      .credit_return      (credit_return),
      .cmd_done           (cmd_done),
      .evt_result         (evt_result),
      .evt_route_miss     (evt_route_miss),
      .evt_acl_hit        (evt_acl_hit),
      .evt_error          (evt_error),
      .evt_error_side     (evt_error_side),
      .evt_error_info     (evt_error_info),
      .evt_error_tag      (evt_error_tag)
  );

  // ==========================================================================
  // Table commands
  // ==========================================================================
  rp_lkp_upd #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_upd (
      .clk            (clk),
      .rst_n          (rst_n),
      .stage_we       (stage_we),
      .stage_wstrb    (reg_wstrb),
      .reg_index      (reg_index),
      .reg_wdata      (reg_wdata),
      .stage_word     (stage_word),
      .read_word      (read_word),
      .push_valid     (push_valid),
      .push_ready     (push_ready),
      .push_op        (push_op),
      .push_ram       (push_ram),
      .push_addr      (push_addr),
      .queue_count    (queue_count),
      .commit_queued  (commit_queued),
      .cmd_valid      (cmd_valid),
      .cmd_launch     (cmd_launch),
      .cmd_op         (cmd_op),
      .cmd_ram        (cmd_ram),
      .cmd_addr       (cmd_addr),
      .cmd_data       (cmd_data),
      .trie_read_valid(trie_read_valid),
      .trie_read_data (trie_read_data),
      .acl_read_valid (acl_read_valid),
      .acl_read_data  (acl_read_data),
      .rule_read_valid(rule_read_valid),
      .rule_read_data (rule_read_data),
      .cmd_done       (cmd_done),
      .done_count     (done_count)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================
  rp_lkp_csr #(
      .VRFS        (VRFS),
      .TRIE_LEVELS (TRIE_LEVELS),
      .TRIE_DEPTHS (TRIE_DEPTHS),
      .RESULT_DEPTH(RESULT_DEPTH),
      .ACL_LEVELS  (ACL_LEVELS),
      .ACL_DEPTHS  (ACL_DEPTHS),
      .BUCKETS     (BUCKETS),
      .QUEUE_DEPTH (QUEUE_DEPTH),
      .LATENCY     (LATENCY),
      .FIFO_DEPTH  (FIFO_DEPTH)
  ) u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_apb_psel    (s_apb_psel),
      .s_apb_penable (s_apb_penable),
      .s_apb_pwrite  (s_apb_pwrite),
      .s_apb_paddr   (s_apb_paddr),
      .s_apb_pwdata  (s_apb_pwdata),
      .s_apb_pstrb   (s_apb_pstrb),
      .s_apb_pprot   (s_apb_pprot),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pready  (s_apb_pready),
      .s_apb_pslverr (s_apb_pslverr),
      .stage_we      (stage_we),
      .reg_wstrb     (reg_wstrb),
      .reg_index     (reg_index),
      .reg_wdata     (reg_wdata),
      .stage_word    (stage_word),
      .read_word     (read_word),
      .push_valid    (push_valid),
      .push_ready    (push_ready),
      .push_op       (push_op),
      .push_ram      (push_ram),
      .push_addr     (push_addr),
      .queue_count   (queue_count),
      .commit_queued (commit_queued),
      .done_count    (done_count),
      .root_ready    (root_ready),
      .root_we       (root_we),
      .root_sel      (root_sel),
      .root_rdata    (root_rdata),
      .active_bank   (active_bank),
      .update_seq    (update_seq),
      .evt_lookup    (evt_lookup),
      .evt_command   (evt_command),
      .evt_commit    (evt_commit),
      .evt_result    (evt_result),
      .evt_route_miss(evt_route_miss),
      .evt_acl_hit   (evt_acl_hit),
      .evt_error     (evt_error),
      .evt_error_side(evt_error_side),
      .evt_error_info(evt_error_info),
      .evt_error_tag (evt_error_tag)
  );

endmodule
