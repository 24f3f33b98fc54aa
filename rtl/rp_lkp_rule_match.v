// ============================================================================
// rp_lkp_rule_match.v : compare of one rule slot with an ACL key
// ============================================================================
`include "rp_lkp_defs.vh"

module rp_lkp_rule_match (
    input  wire [`RP_LKP_SLOT_W-1:0] slot,
    input  wire [`RP_LKP_AKEY_W-1:0] key,
    input  wire                      bank,
    output wire                      match
);

  // verilog_format: off
  localparam ADDR_W  = `RP_LKP_ADDR_W;
  localparam PLEN_W  = `RP_LKP_PLEN_W;
  localparam PORT_W  = `RP_LKP_L4PORT_W;
  localparam IPV4_W  = 32;
  // verilog_format: on

  // ==========================================================================
  // Key fields
  // ==========================================================================
  wire                        key_family = key[`RP_LKP_AK_FAMILY_LSB];
  wire [          ADDR_W-1:0] key_src = key[`RP_LKP_AK_SRC_LSB+:ADDR_W];
  wire [          ADDR_W-1:0] key_dst = key[`RP_LKP_AK_DST_LSB+:ADDR_W];
  wire [ `RP_LKP_PROTO_W-1:0] key_proto = key[`RP_LKP_AK_PROTO_LSB+:`RP_LKP_PROTO_W];
  wire [          PORT_W-1:0] key_sport = key[`RP_LKP_AK_SPORT_LSB+:PORT_W];
  wire [          PORT_W-1:0] key_dport = key[`RP_LKP_AK_DPORT_LSB+:PORT_W];
  wire                        key_l4_valid = key[`RP_LKP_AK_L4V_LSB];
  wire [  `RP_LKP_DSCP_W-1:0] key_dscp = key[`RP_LKP_AK_DSCP_LSB+:`RP_LKP_DSCP_W];
  wire [ `RP_LKP_FLAGS_W-1:0] key_flags = key[`RP_LKP_AK_FLAGS_LSB+:`RP_LKP_FLAGS_W];
  wire [`RP_LKP_INPORT_W-1:0] key_port = key[`RP_LKP_AK_INPORT_LSB+:`RP_LKP_INPORT_W];

  // ==========================================================================
  // Slot fields
  // ==========================================================================
  wire [                 1:0] live = slot[`RP_LKP_SL_LIVE_LSB+:2];
  wire                        family = slot[`RP_LKP_SL_FAMILY_LSB];
  wire                        l4_required = slot[`RP_LKP_SL_L4REQ_LSB];
  wire [          PLEN_W-1:0] src_len = slot[`RP_LKP_SL_SLEN_LSB+:PLEN_W];
  wire [          PLEN_W-1:0] dst_len = slot[`RP_LKP_SL_DLEN_LSB+:PLEN_W];
  wire [          ADDR_W-1:0] src = slot[`RP_LKP_SL_SRC_LSB+:ADDR_W];
  wire [          ADDR_W-1:0] dst = slot[`RP_LKP_SL_DST_LSB+:ADDR_W];
  wire [ `RP_LKP_PROTO_W-1:0] proto = slot[`RP_LKP_SL_PROTO_LSB+:`RP_LKP_PROTO_W];
  wire [ `RP_LKP_PROTO_W-1:0] proto_mask = slot[`RP_LKP_SL_PMASK_LSB+:`RP_LKP_PROTO_W];
  wire [          PORT_W-1:0] sport_lo = slot[`RP_LKP_SL_SPLO_LSB+:PORT_W];
  wire [          PORT_W-1:0] sport_hi = slot[`RP_LKP_SL_SPHI_LSB+:PORT_W];
  wire [          PORT_W-1:0] dport_lo = slot[`RP_LKP_SL_DPLO_LSB+:PORT_W];
  wire [          PORT_W-1:0] dport_hi = slot[`RP_LKP_SL_DPHI_LSB+:PORT_W];
  wire [  `RP_LKP_DSCP_W-1:0] dscp = slot[`RP_LKP_SL_DSCP_LSB+:`RP_LKP_DSCP_W];
  wire [  `RP_LKP_DSCP_W-1:0] dscp_mask = slot[`RP_LKP_SL_DMASK_LSB+:`RP_LKP_DSCP_W];
  wire [ `RP_LKP_FLAGS_W-1:0] flags = slot[`RP_LKP_SL_FLAGS_LSB+:`RP_LKP_FLAGS_W];
  wire [ `RP_LKP_FLAGS_W-1:0] flags_mask = slot[`RP_LKP_SL_FMASK_LSB+:`RP_LKP_FLAGS_W];
  wire [`RP_LKP_INPORT_W-1:0] port = slot[`RP_LKP_SL_PORT_LSB+:`RP_LKP_INPORT_W];
  wire [`RP_LKP_INPORT_W-1:0] port_mask = slot[`RP_LKP_SL_PTMASK_LSB+:`RP_LKP_INPORT_W];

  // ==========================================================================
  // Prefix masks
  // ==========================================================================
  // The mask follows the key's family, which is a flop, so only the length
  // comes late from the RAM. A slot of the other family fails the family
  // compare whatever its mask.
  function [ADDR_W-1:0] prefix_mask;
    input ipv6;
    input [PLEN_W-1:0] length;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < ADDR_W; bit_index = bit_index + 1)
      if (ipv6) prefix_mask[bit_index] = ({24'd0, length} > (ADDR_W - 1 - bit_index));
      else if (bit_index < IPV4_W)
        prefix_mask[bit_index] = ({24'd0, length} > (IPV4_W - 1 - bit_index));
      else prefix_mask[bit_index] = 1'b0;
    end
  endfunction

  wire [ADDR_W-1:0] src_mask = prefix_mask(key_family, src_len);
  wire [ADDR_W-1:0] dst_mask = prefix_mask(key_family, dst_len);

  // ==========================================================================
  // Field compares
  // ==========================================================================
  wire              live_ok = bank ? live[1] : live[0];
  wire              family_ok = (family == key_family);
  wire              src_ok = ~|((key_src ^ src) & src_mask);
  wire              dst_ok = ~|((key_dst ^ dst) & dst_mask);
  wire              proto_ok = ~|((key_proto ^ proto) & proto_mask);
  wire              sport_ok = (key_sport >= sport_lo) & (key_sport <= sport_hi);
  wire              dport_ok = (key_dport >= dport_lo) & (key_dport <= dport_hi);
  wire              l4_ok = ~l4_required | key_l4_valid;
  wire              dscp_ok = ~|((key_dscp ^ dscp) & dscp_mask);
  wire              flags_ok = ~|((key_flags ^ flags) & flags_mask);
  wire              port_ok = ~|((key_port ^ port) & port_mask);

  assign match = live_ok & family_ok & src_ok & dst_ok & proto_ok & sport_ok & dport_ok & l4_ok &
      dscp_ok & flags_ok & port_ok;

  // ==========================================================================
  // Unused
  // ==========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // Priority, rule ID and action are taken by the winner select.
  wire unused_result = ^slot[`RP_LKP_SLOT_W-1:`RP_LKP_SL_PRIO_LSB];
  // verilator lint_on UNUSEDSIGNAL

endmodule
