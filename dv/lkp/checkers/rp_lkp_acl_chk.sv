// ============================================================================
// rp_lkp_acl_chk.sv : ACL node RAM access and walk timing assertions
// ============================================================================
`include "rp_lkp_defs.vh"

module rp_lkp_acl_chk #(
    parameter int                          ACL_LEVELS = 8,
    parameter     [32*`RP_LKP_MAX_ACL-1:0] ACL_DEPTHS = '0,
    parameter int                          DELAY      = 8,
    parameter int                          STATES     = ACL_LEVELS + DELAY + 1
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [                STATES-1:0] state_valid,
    input logic [                STATES-1:0] state_cmd,
    input logic [   STATES*`RP_LKP_OP_W-1:0] state_op,
    input logic [  STATES*`RP_LKP_RAM_W-1:0] state_ram,
    input logic [STATES*`RP_LKP_TADDR_W-1:0] state_addr,
    input logic [                STATES-1:0] state_read,
    input logic [            ACL_LEVELS-1:0] ram_enable,
    input logic [            ACL_LEVELS-1:0] ram_write,
    input logic [            ACL_LEVELS-1:0] level_read_start,
    input logic                              read_valid
);

  // verilog_format: off
  localparam int OP_W   = `RP_LKP_OP_W;
  localparam int RAM_W  = `RP_LKP_RAM_W;
  localparam int ADDR_W = `RP_LKP_TADDR_W;
  localparam int WALK   = ACL_LEVELS * `RP_LKP_LEVEL_STAGES + DELAY;
  // verilog_format: on

  // ==========================================================================
  // Per level
  // ==========================================================================
  for (genvar k = 0; k < ACL_LEVELS; k++) begin : g_level
    localparam int DEPTH = ACL_DEPTHS[32*k+:32];

    logic [OP_W-1:0] op;
    logic [RAM_W-1:0] ram;
    logic [ADDR_W-1:0] addr;
    logic lookup_read;
    logic bubble_access;

    assign op = state_op[k*OP_W+:OP_W];
    assign ram = state_ram[k*RAM_W+:RAM_W];
    assign addr = state_addr[k*ADDR_W+:ADDR_W];
    assign lookup_read = state_valid[k] && !state_cmd[k] && state_read[k];
    assign bubble_access = state_valid[k] && state_cmd[k] && ram == `RP_LKP_RAM_ACL0 + k &&
        (op == `RP_LKP_OP_WRITE || op == `RP_LKP_OP_READ);

    a_enable_in_slot :
    assert property (@(posedge clk) disable iff (!rst_n) ram_enable[k] |-> state_valid[k])
    else $error("rp_lkp_acl: level %0d RAM enabled in an empty slot", k);

    // One slot is one lookup or one bubble, so one access at most
    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n)
        ram_enable[k] |-> lookup_read != bubble_access)
    else $error("rp_lkp_acl: level %0d RAM enabled without one owner", k);

    a_lookup_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        ram_enable[k] && !state_cmd[k] |-> addr < DEPTH)
    else $error("rp_lkp_acl: level %0d read at %0d past the RAM", k, addr);

    a_lookup_served :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_read && addr < DEPTH |-> ram_enable[k])
    else $error("rp_lkp_acl: level %0d walk did not read its node", k);

    a_bubble_served :
    assert property (@(posedge clk) disable iff (!rst_n) bubble_access |-> ram_enable[k])
    else $error("rp_lkp_acl: level %0d bubble did not reach its RAM", k);

    a_write_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        ram_write[k] |-> ram_enable[k] && bubble_access && op == `RP_LKP_OP_WRITE)
    else $error("rp_lkp_acl: level %0d write without a WRITE bubble", k);

    a_read_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        level_read_start[k] == (bubble_access && op == `RP_LKP_OP_READ))
    else $error("rp_lkp_acl: level %0d READ not reported", k);
  end

  // ==========================================================================
  // Walk timing
  // ==========================================================================
  a_fixed_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_valid[0] |-> ##WALK state_valid[STATES-1])
  else $error("rp_lkp_acl: slot not out %0d cycles after entry", WALK);

  a_no_extra_out :
  assert property (@(posedge clk) disable iff (!rst_n) state_valid[STATES-1] |-> $past(
      state_valid[0], WALK
  ))
  else $error("rp_lkp_acl: bucket without a slot %0d cycles before", WALK);

  a_cmd_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_valid[STATES-1] |-> state_cmd[STATES-1] == $past(
      state_cmd[0], WALK
  ))
  else $error("rp_lkp_acl: lookup and bubble swapped in the walk");

  a_read_reported :
  assert property (@(posedge clk) disable iff (!rst_n) |level_read_start |=> read_valid)
  else $error("rp_lkp_acl: READ not reported the next cycle");

  a_read_asked :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> $past(|level_read_start))
  else $error("rp_lkp_acl: read data without a READ");

endmodule

bind rp_lkp_acl rp_lkp_acl_chk #(
    .ACL_LEVELS(ACL_LEVELS),
    .ACL_DEPTHS(ACL_DEPTHS),
    .DELAY     (DELAY)
) u_acl_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .state_valid     (state_valid),
    .state_cmd       (state_cmd),
    .state_op        (state_op),
    .state_ram       (state_ram),
    .state_addr      (state_addr),
    .state_read      (state_read),
    .ram_enable      (ram_enable),
    .ram_write       (ram_write),
    .level_read_start(level_read_start),
    .read_valid      (read_valid)
);
