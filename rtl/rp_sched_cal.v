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
  localparam KEY_W = SLOT_W + 1;

  reg  [         SLOT_W-1:0] last_slot_reg;

  // ==========================================================================
  // Next slot of every port
  // ==========================================================================
  // Each port finds its first slot after the pointer from registers alone.
  // Port eligibility arrives late, so it only enters the final choice among
  // ports below.
  wire [      NUM_PORTS-1:0] port_found;
  wire [NUM_PORTS*KEY_W-1:0] port_key;

  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_next
      localparam [PORT_W-1:0] ID = p;

      // Slots of the port, kept in registers that load a cycle after a
      // calendar write, so the search starts from a clock edge.
      reg     [SLOTS-1:0] own_next;
      reg     [SLOTS-1:0] own_reg;
      integer             i;

      always @* begin
        for (i = 0; i < SLOTS; i = i + 1) begin
          own_next[i] = (cfg_cal_port[i*PORT_W+:PORT_W] == ID) & (i[SLOT_W:0] < cfg_cal_len);
        end
      end

      wire own_en = own_next != own_reg;

      always @(posedge clk) begin
        if (!rst_n) own_reg <= {SLOTS{1'b0}};
        else if (own_en) own_reg <= own_next;
      end

      wire              wrap;
      wire [SLOT_W-1:0] index;

      /* verilator lint_off PINCONNECTEMPTY */
      // Only the index and the wrap flag of the slot are needed.
      rp_sched_rr #(
          .WIDTH  (SLOTS),
          .INDEX_W(SLOT_W)
      ) u_slot_rr (
          .mask (own_reg),
          .last (last_slot_reg),
          .found(port_found[p]),
          .wrap (wrap),
          .grant(),
          .index(index)
      );
      /* verilator lint_on PINCONNECTEMPTY */

      // A slot reached by wrapping comes after every slot past the pointer
      assign port_key[p*KEY_W+:KEY_W] = {wrap, index};
    end
  endgenerate

  // ==========================================================================
  // Earliest eligible port
  // ==========================================================================
  wire    [NUM_PORTS-1:0] port_cand = port_elig & port_found;
  reg     [NUM_PORTS-1:0] port_grant;
  reg     [NUM_PORTS-1:0] port_ahead;
  integer                 a;
  integer                 r;

  always @* begin
    for (a = 0; a < NUM_PORTS; a = a + 1) begin
      for (r = 0; r < NUM_PORTS; r = r + 1) begin
        port_ahead[r] = (r != a) & port_cand[r] &
                        (port_key[r*KEY_W+:KEY_W] < port_key[a*KEY_W+:KEY_W]);
      end
      port_grant[a] = port_cand[a] & ~|port_ahead;
    end
  end

  assign eval = |port_cand;

  // One-hot grant to slot and port number
  reg     [SLOT_W-1:0] slot_index;
  reg     [PORT_W-1:0] slot_port;
  integer              n;

  always @* begin
    slot_index = {SLOT_W{1'b0}};
    slot_port  = {PORT_W{1'b0}};
    for (n = 0; n < NUM_PORTS; n = n + 1) begin
      slot_index = slot_index | (port_key[n*KEY_W+:SLOT_W] & {SLOT_W{port_grant[n]}});
      slot_port  = slot_port | (n[PORT_W-1:0] & {PORT_W{port_grant[n]}});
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
