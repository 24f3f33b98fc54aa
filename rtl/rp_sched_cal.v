// ============================================================================
// rp_sched_cal.v : port calendar and first pipeline stage
// ============================================================================
`include "rp_tm_defs.vh"

module rp_sched_cal #(
    parameter NUM_PORTS = 18,
    parameter PORT_W    = 5
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire [           NUM_PORTS-1:0] port_elig,
    input  wire [`RP_CAL_SLOTS*PORT_W-1:0] cfg_cal_port,
    input  wire [             `RP_CAL_W:0] cfg_cal_len,
    output wire                            eval,
    output wire                            sel_valid,
    output wire [              PORT_W-1:0] sel_port
);

  localparam SLOTS = `RP_CAL_SLOTS;
  localparam SLOT_W = `RP_CAL_W;
  localparam PORT_SPAN = 1 << PORT_W;

  // ==========================================================================
  // Slot eligibility
  // ==========================================================================
  // Slot codes at or above NUM_PORTS name no port and are never eligible.
  wire    [PORT_SPAN-1:0] elig_span = {{(PORT_SPAN - NUM_PORTS) {1'b0}}, port_elig};
  reg     [    SLOTS-1:0] slot_ok;
  integer                 i;

  always @* begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      slot_ok[i] = elig_span[cfg_cal_port[i*PORT_W+:PORT_W]] & (i[SLOT_W:0] < cfg_cal_len);
    end
  end

  // ==========================================================================
  // Next eligible slot after the last one taken
  // ==========================================================================
  reg  [SLOT_W-1:0] last_slot_reg;
  wire [ SLOTS-1:0] slot_grant;
  wire [SLOT_W-1:0] slot_index;

  /* verilator lint_off PINCONNECTEMPTY */
  // The calendar pointer needs no wrap flag.
  rp_sched_rr #(
      .WIDTH  (SLOTS),
      .INDEX_W(SLOT_W)
  ) u_slot_rr (
      .mask (slot_ok),
      .last (last_slot_reg),
      .found(eval),
      .wrap (),
      .grant(slot_grant),
      .index(slot_index)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  reg     [PORT_W-1:0] slot_port;
  reg     [ SLOTS-1:0] port_bit;
  integer              b;
  integer              j;

  always @* begin
    for (b = 0; b < PORT_W; b = b + 1) begin
      for (j = 0; j < SLOTS; j = j + 1) port_bit[j] = slot_grant[j] & cfg_cal_port[j*PORT_W+b];
      slot_port[b] = |port_bit;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  // The pointer resets to the top slot so that the first search starts at 0.
  always @(posedge clk) begin
    if (!rst_n) last_slot_reg <= {SLOT_W{1'b1}};
    else if (eval) last_slot_reg <= slot_index;
  end

  reg               sel_valid_reg;
  reg  [PORT_W-1:0] sel_port_reg;

  wire              sel_valid_en = eval | sel_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) sel_valid_reg <= 1'b0;
    else if (sel_valid_en) sel_valid_reg <= eval;
  end

  always @(posedge clk) begin
    if (eval) sel_port_reg <= slot_port;
  end

  assign sel_valid = sel_valid_reg;
  assign sel_port  = sel_port_reg;

endmodule
