// ============================================================================
// rp_lkp_head.v : key register, root table and head-slot arbiter
// ============================================================================
`include "rp_lkp_defs.vh"

module rp_lkp_head #(
    parameter VRFS       = 16,
    parameter CREDITS    = 42,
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
    // Command queue head
    input  wire                          cmd_valid,
    output wire                          cmd_launch,
    input  wire [      `RP_LKP_OP_W-1:0] cmd_op,
    input  wire [     `RP_LKP_RAM_W-1:0] cmd_ram,
    input  wire [   `RP_LKP_TADDR_W-1:0] cmd_addr,
    input  wire [    `RP_LKP_SLOT_W-1:0] cmd_data,
    input  wire                          commit_queued,
    input  wire                          credit_return,
    // Standby root access
    output wire                          root_ready,
    input  wire                          root_we,
    input  wire [                   6:0] root_sel,
    // Root entries hold 17 bits of the register
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`RP_LKP_APB_DATA_W-1:0] root_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                   3:0] root_wstrb,
    output wire [`RP_LKP_APB_DATA_W-1:0] root_rdata,
    // Route walk slot
    output wire                          m_trie_valid,
    output wire                          m_trie_cmd,
    output wire [      `RP_LKP_OP_W-1:0] m_trie_op,
    output wire [     `RP_LKP_RAM_W-1:0] m_trie_ram,
    output wire [   `RP_LKP_TADDR_W-1:0] m_trie_addr,
    output wire [   `RP_LKP_TNODE_W-1:0] m_trie_data,
    output wire [     `RP_LKP_TAG_W-1:0] m_trie_tag,
    output wire [     `RP_LKP_SEQ_W-1:0] m_trie_seq,
    output wire                          m_trie_family,
    output wire [    `RP_LKP_ADDR_W-1:0] m_trie_dst,
    output wire                          m_trie_root_valid,
    output wire [   `RP_LKP_TADDR_W-1:0] m_trie_root_addr,
    output wire                          m_trie_default_valid,
    output wire [   `RP_LKP_RDATA_W-1:0] m_trie_default_data,
    // ACL walk slot
    output wire                          m_acl_valid,
    output wire                          m_acl_cmd,
    output wire [      `RP_LKP_OP_W-1:0] m_acl_op,
    output wire [     `RP_LKP_RAM_W-1:0] m_acl_ram,
    output wire [   `RP_LKP_TADDR_W-1:0] m_acl_addr,
    output wire [    `RP_LKP_SLOT_W-1:0] m_acl_data,
    output wire [    `RP_LKP_AKEY_W-1:0] m_acl_key,
    output wire                          m_acl_bank,
    output wire                          m_acl_root_valid,
    output wire [   `RP_LKP_TADDR_W-1:0] m_acl_root_addr,
    output wire [  `RP_LKP_ACTION_W-1:0] m_acl_default,
    // Status and events
    output wire                          active_bank,
    output wire [     `RP_LKP_SEQ_W-1:0] update_seq,
    output wire                          evt_lookup,
    output wire                          evt_command,
    output wire                          evt_commit
);

  // verilog_format: off
  localparam ROUTES      = 2 * VRFS;
  localparam ROUTE_W     = (ROUTES > 1) ? $clog2(ROUTES) : 1;
  localparam CREDIT_W    = $clog2(CREDITS + 1);
  localparam WAIT_W      = $clog2(FORCE_WAIT + 1);
  localparam ROOT_W      = `RP_LKP_TADDR_W + 1;
  localparam ENTRIES     = 2 * ROUTES + 4;
  localparam TADDR_W     = `RP_LKP_TADDR_W;
  localparam ADDR_W      = `RP_LKP_ADDR_W;
  localparam SLOT_W      = `RP_LKP_SLOT_W;
  localparam AKEY_W      = `RP_LKP_AKEY_W;
  localparam DATA_W      = `RP_LKP_APB_DATA_W;
  localparam V4_W        = 32;
  // Register numbers of root_sel, (offset - 0x100) / 4
  localparam SEL_RT_DEF   = 32;
  localparam SEL_ACL_NODE = 64;
  localparam SEL_ACL_DEF  = 66;

  localparam [31:0] CREDIT_FULL = CREDITS;
  localparam [31:0] WAIT_LAST   = FORCE_WAIT - 1;
  // verilog_format: on

  // Register number of root table entry e. Entries are the route nodes,
  // the route defaults, the ACL nodes and the ACL defaults in that order.
  function integer entry_sel;
    input integer entry;
    begin
      if (entry < ROUTES) entry_sel = entry;
      else if (entry < 2 * ROUTES) entry_sel = SEL_RT_DEF + entry - ROUTES;
      else if (entry < 2 * ROUTES + 2) entry_sel = SEL_ACL_NODE + entry - 2 * ROUTES;
      else entry_sel = SEL_ACL_DEF + entry - 2 * ROUTES - 2;
    end
  endfunction

  // Stored bits of entry e. An ACL default has no valid bit.
  function [ROOT_W-1:0] entry_mask;
    input integer entry;
    begin
      if (entry >= 2 * ROUTES + 2) entry_mask = {1'b0, {TADDR_W{1'b1}}};
      else entry_mask = {ROOT_W{1'b1}};
    end
  endfunction

  // VRF to route index, VRFs at or above VRFS wrapping
  function [ROUTE_W-1:0] route_index;
    input family;
    input [`RP_LKP_VRF_W-1:0] vrf;
    integer value;
    integer index;
    begin
      index = 0;
      for (value = 0; value < (1 << `RP_LKP_VRF_W); value = value + 1) begin
        if (vrf == value[`RP_LKP_VRF_W-1:0]) index = value % VRFS;
      end
      if (family) index = index + VRFS;
      route_index = index[ROUTE_W-1:0];
    end
  endfunction

  // ==========================================================================
  // Head-slot arbiter
  // ==========================================================================
  reg  [     CREDIT_W-1:0] credit_reg;
  reg                      credit_ok_reg;
  reg  [       WAIT_W-1:0] wait_reg;
  reg  [`RP_LKP_SEQ_W-1:0] seq_reg;
  wire                     force_slot;
  wire                     key_accept;
  wire                     launch;
  reg  [     CREDIT_W-1:0] credit_next;

  // A forced slot is known from flops, so s_key_ready never looks at s_key_valid
  assign force_slot = cmd_valid & (wait_reg == WAIT_LAST[WAIT_W-1:0]);
  assign s_key_ready = rst_n & credit_ok_reg & ~force_slot;
  assign key_accept = s_key_valid & s_key_ready;
  assign launch = rst_n & cmd_valid & ~key_accept;
  assign cmd_launch = launch;

  always @* begin
    credit_next = credit_reg;
    if (key_accept & ~credit_return) credit_next = credit_reg - 1'b1;
    else if (credit_return & ~key_accept) credit_next = credit_reg + 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg    <= CREDIT_FULL[CREDIT_W-1:0];
      credit_ok_reg <= 1'b1;
    end else if (key_accept | credit_return) begin
      credit_reg    <= credit_next;
      credit_ok_reg <= credit_next != {CREDIT_W{1'b0}};
    end
  end

  // Keys let past a waiting command
  always @(posedge clk) begin
    if (!rst_n) wait_reg <= {WAIT_W{1'b0}};
    else if (launch) wait_reg <= {WAIT_W{1'b0}};
    else if (cmd_valid & key_accept) wait_reg <= wait_reg + 1'b1;
  end

  // Update sequence
  always @(posedge clk) begin
    if (!rst_n) seq_reg <= {`RP_LKP_SEQ_W{1'b0}};
    else if (launch) seq_reg <= seq_reg + 1'b1;
  end

  assign update_seq = seq_reg;

  // ==========================================================================
  // Key register
  // ==========================================================================
  reg                      slot_key_reg;
  reg                      slot_cmd_reg;
  reg                      slot_commit_reg;
  reg  [ `RP_LKP_OP_W-1:0] slot_op_reg;
  reg  [`RP_LKP_RAM_W-1:0] slot_ram_reg;
  reg  [      TADDR_W-1:0] slot_addr_reg;
  reg  [       SLOT_W-1:0] slot_payload_reg;
  reg  [`RP_LKP_TAG_W-1:0] slot_tag_reg;
  reg  [`RP_LKP_SEQ_W-1:0] slot_seq_reg;
  reg  [      ROUTE_W-1:0] slot_route_reg;
  wire [       ADDR_W-1:0] key_src;
  wire [       ADDR_W-1:0] key_dst;
  wire [       AKEY_W-1:0] key_acl;

  // IPv4 keys drop the upper address bits here, once for both walks
  assign key_src = s_key_family ? s_key_src : {{(ADDR_W - V4_W) {1'b0}}, s_key_src[V4_W-1:0]};
  assign key_dst = s_key_family ? s_key_dst : {{(ADDR_W - V4_W) {1'b0}}, s_key_dst[V4_W-1:0]};
  assign key_acl = {
    s_key_family,
    key_src,
    key_dst,
    s_key_proto,
    s_key_sport,
    s_key_dport,
    s_key_l4_valid,
    s_key_dscp,
    s_key_flags,
    s_key_port
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_key_reg    <= 1'b0;
      slot_cmd_reg    <= 1'b0;
      slot_commit_reg <= 1'b0;
    end else begin
      slot_key_reg    <= key_accept;
      slot_cmd_reg    <= launch;
      slot_commit_reg <= launch & (cmd_op == `RP_LKP_OP_COMMIT);
    end
  end

  // The payload register holds the ACL key of a lookup or the data of a
  // bubble, since a slot never carries both.
  always @(posedge clk) begin
    if (key_accept) begin
      slot_payload_reg <= {{(SLOT_W - AKEY_W) {1'b0}}, key_acl};
      slot_tag_reg     <= s_key_tag;
      slot_seq_reg     <= seq_reg;
      slot_route_reg   <= route_index(s_key_family, s_key_vrf);
    end else if (launch) begin
      slot_payload_reg <= cmd_data;
      slot_op_reg      <= cmd_op;
      slot_ram_reg     <= cmd_ram;
      slot_addr_reg    <= cmd_addr;
    end
  end

  // ==========================================================================
  // Root table
  // ==========================================================================
  reg     [ENTRIES*ROOT_W-1:0] bank0_reg;
  reg     [ENTRIES*ROOT_W-1:0] bank1_reg;
  reg                          active_reg;
  reg                          root_ready_reg;
  wire    [ENTRIES*ROOT_W-1:0] active_roots;
  wire    [ENTRIES*ROOT_W-1:0] standby_roots;
  reg     [        ROOT_W-1:0] strobe_mask;
  reg     [ENTRIES*ROOT_W-1:0] written_roots;
  reg     [       ENTRIES-1:0] entry_we;
  reg     [        ROOT_W-1:0] standby_read;
  integer                      entry;

  assign active_roots  = active_reg ? bank1_reg : bank0_reg;
  assign standby_roots = active_reg ? bank0_reg : bank1_reg;

  always @* begin
    for (entry = 0; entry < ROOT_W; entry = entry + 1) strobe_mask[entry] = root_wstrb[entry/8];
  end

  // Standby writes and reads
  always @* begin
    written_roots = standby_roots;
    entry_we      = {ENTRIES{1'b0}};
    standby_read  = {ROOT_W{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if ({{25{1'b0}}, root_sel} == entry_sel(entry)) begin
        entry_we[entry] = root_we;
        standby_read    = standby_roots[entry*ROOT_W+:ROOT_W];
      end
      written_roots[entry*ROOT_W+:ROOT_W] = entry_mask(entry) &
          ((standby_roots[entry*ROOT_W+:ROOT_W] & ~strobe_mask) |
           (root_wdata[ROOT_W-1:0] & strobe_mask));
    end
  end

  assign root_rdata = {{(DATA_W - ROOT_W) {1'b0}}, standby_read};

  // A commit flips the banks and copies the new active bank into the new
  // standby bank at one edge. Standby writes wait on root_ready meanwhile.
  always @(posedge clk) begin
    if (!rst_n) begin
      bank0_reg  <= {(ENTRIES * ROOT_W) {1'b0}};
      bank1_reg  <= {(ENTRIES * ROOT_W) {1'b0}};
      active_reg <= 1'b0;
    end else if (slot_commit_reg) begin
      active_reg <= ~active_reg;
      if (active_reg) bank1_reg <= bank0_reg;
      else bank0_reg <= bank1_reg;
    end else begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (entry_we[entry]) begin
          if (active_reg) bank0_reg[entry*ROOT_W+:ROOT_W] <= written_roots[entry*ROOT_W+:ROOT_W];
          else bank1_reg[entry*ROOT_W+:ROOT_W] <= written_roots[entry*ROOT_W+:ROOT_W];
        end
      end
    end
  end

  // Low from the cycle after a commit is queued to the cycle after its flip
  always @(posedge clk) begin
    if (!rst_n) root_ready_reg <= 1'b1;
    else root_ready_reg <= ~commit_queued;
  end

  assign root_ready  = root_ready_reg;
  assign active_bank = active_reg;

  // ==========================================================================
  // Root read
  // ==========================================================================
  wire [          ROOT_W-1:0] route_node;
  wire [          ROOT_W-1:0] route_default;
  wire [          ROOT_W-1:0] acl_node;
  wire [`RP_LKP_ACTION_W-1:0] acl_default;
  wire                        family;

  assign family = slot_payload_reg[`RP_LKP_AK_FAMILY_LSB];
  assign route_node = active_roots[slot_route_reg*ROOT_W+:ROOT_W];
  assign route_default = active_roots[ROUTES*ROOT_W+slot_route_reg*ROOT_W+:ROOT_W];
  assign acl_node = active_roots[(2*ROUTES+family)*ROOT_W+:ROOT_W];
  assign acl_default = active_roots[(2*ROUTES+2+family)*ROOT_W+:`RP_LKP_ACTION_W];

  // ==========================================================================
  // Slot outputs
  // ==========================================================================
  reg                        out_valid_reg;
  reg                        out_cmd_reg;
  reg [    `RP_LKP_OP_W-1:0] out_op_reg;
  reg [   `RP_LKP_RAM_W-1:0] out_ram_reg;
  reg [         TADDR_W-1:0] out_addr_reg;
  reg [          SLOT_W-1:0] out_payload_reg;
  reg [   `RP_LKP_TAG_W-1:0] out_tag_reg;
  reg [   `RP_LKP_SEQ_W-1:0] out_seq_reg;
  reg                        out_bank_reg;
  reg [          ROOT_W-1:0] out_route_node_reg;
  reg [          ROOT_W-1:0] out_route_default_reg;
  reg [          ROOT_W-1:0] out_acl_node_reg;
  reg [`RP_LKP_ACTION_W-1:0] out_acl_default_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_cmd_reg   <= 1'b0;
    end else begin
      out_valid_reg <= slot_key_reg | slot_cmd_reg;
      out_cmd_reg   <= slot_cmd_reg;
    end
  end

  always @(posedge clk) begin
    if (slot_key_reg | slot_cmd_reg) out_payload_reg <= slot_payload_reg;
  end

  always @(posedge clk) begin
    if (slot_cmd_reg) begin
      out_op_reg   <= slot_op_reg;
      out_ram_reg  <= slot_ram_reg;
      out_addr_reg <= slot_addr_reg;
    end
  end

  always @(posedge clk) begin
    if (slot_key_reg) begin
      out_tag_reg           <= slot_tag_reg;
      out_seq_reg           <= slot_seq_reg;
      out_bank_reg          <= active_reg;
      out_route_node_reg    <= route_node;
      out_route_default_reg <= route_default;
      out_acl_node_reg      <= acl_node;
      out_acl_default_reg   <= acl_default;
    end
  end

  // Route walk
  assign m_trie_valid         = out_valid_reg;
  assign m_trie_cmd           = out_cmd_reg;
  assign m_trie_op            = out_op_reg;
  assign m_trie_ram           = out_ram_reg;
  assign m_trie_addr          = out_addr_reg;
  assign m_trie_data          = out_payload_reg[`RP_LKP_TNODE_W-1:0];
  assign m_trie_tag           = out_tag_reg;
  assign m_trie_seq           = out_seq_reg;
  assign m_trie_family        = out_payload_reg[`RP_LKP_AK_FAMILY_LSB];
  assign m_trie_dst           = out_payload_reg[`RP_LKP_AK_DST_LSB+:ADDR_W];
  assign m_trie_root_valid    = out_route_node_reg[TADDR_W];
  assign m_trie_root_addr     = out_route_node_reg[TADDR_W-1:0];
  assign m_trie_default_valid = out_route_default_reg[TADDR_W];
  assign m_trie_default_data  = out_route_default_reg[`RP_LKP_RDATA_W-1:0];

  // ACL walk
  assign m_acl_valid          = out_valid_reg;
  assign m_acl_cmd            = out_cmd_reg;
  assign m_acl_op             = out_op_reg;
  assign m_acl_ram            = out_ram_reg;
  assign m_acl_addr           = out_addr_reg;
  assign m_acl_data           = out_payload_reg;
  assign m_acl_key            = out_payload_reg[AKEY_W-1:0];
  assign m_acl_bank           = out_bank_reg;
  assign m_acl_root_valid     = out_acl_node_reg[TADDR_W];
  assign m_acl_root_addr      = out_acl_node_reg[TADDR_W-1:0];
  assign m_acl_default        = out_acl_default_reg;

  // ==========================================================================
  // Events
  // ==========================================================================
  assign evt_lookup           = slot_key_reg;
  assign evt_command          = slot_cmd_reg;
  assign evt_commit           = slot_commit_reg;

endmodule
