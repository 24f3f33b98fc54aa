// ============================================================================
// rp_sched_cal_chk.sv : calendar candidate stage and search assertions
// ============================================================================
`include "rp_tm_defs.vh"

module rp_sched_cal_chk #(
    parameter NUM_PORTS = 18,
    parameter PORT_W    = 5
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [`RP_CAL_SLOTS*PORT_W-1:0] cfg_cal_port,
    input logic [             `RP_CAL_W:0] cfg_cal_len,
    input logic                            cfg_cal_load,
    input logic [           NUM_PORTS-1:0] elig_reg,
    input logic [           NUM_PORTS-1:0] pre_cand_reg,
    input logic [           NUM_PORTS-1:0] window1_reg,
    input logic [           NUM_PORTS-1:0] window2_reg,
    input logic [           NUM_PORTS-1:0] window3_reg,
    input logic [           NUM_PORTS-1:0] port_cand,
    input logic [           NUM_PORTS-1:0] port_grant,
    input logic [       `RP_CAL_SLOTS-1:0] slot_cand,
    input logic [       `RP_CAL_SLOTS-1:0] slot_grant,
    input logic [       `RP_CAL_SLOTS-1:0] after_reg,
    input logic [       `RP_CAL_SLOTS-1:0] after_next,
    input logic                            cal_found,
    input logic                            cal_take,
    input logic [           NUM_PORTS-1:0] claim_held
);

  localparam SLOTS = `RP_CAL_SLOTS;
  localparam SLOT_W = `RP_CAL_W;

  // ==========================================================================
  // Calendar seen by the search
  // ==========================================================================
  // The search works on the calendar loaded two cycles before, so the
  // register values are staged twice here.
  logic [SLOTS*PORT_W-1:0] loaded_port;
  logic [        SLOT_W:0] loaded_len;
  logic [SLOTS*PORT_W-1:0] search_port;
  logic [        SLOT_W:0] search_len;
  logic                    load_late;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded_len <= '0;
      search_len <= '0;
      load_late  <= 1'b0;
    end else begin
      load_late <= cfg_cal_load;
      if (cfg_cal_load) begin
        loaded_port <= cfg_cal_port;
        loaded_len  <= cfg_cal_len;
      end
      if (load_late) begin
        search_port <= loaded_port;
        search_len  <= loaded_len;
      end
    end
  end

  // ==========================================================================
  // Reference candidates and search
  // ==========================================================================
  logic [NUM_PORTS-1:0] ref_port_cand;
  logic [    SLOTS-1:0] ref_slot_cand;
  logic [    SLOTS-1:0] ref_grant;
  logic [    SLOTS-1:0] ref_after;
  logic [NUM_PORTS-1:0] ref_port;
  logic                 found_upper;
  logic                 found_any;

  assign ref_port_cand = elig_reg & ~(window1_reg | window2_reg | window3_reg);

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      ref_slot_cand[s] = (s < search_len) && (search_port[s*PORT_W+:PORT_W] < NUM_PORTS) &&
                         ref_port_cand[search_port[s*PORT_W+:PORT_W]];
    end
  end

  // First candidate after the pointer, else the first from slot 0
  always_comb begin
    ref_grant   = '0;
    ref_after   = '0;
    ref_port    = '0;
    found_upper = 1'b0;
    found_any   = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (!found_upper && ref_slot_cand[s] && after_reg[s]) begin
        found_upper  = 1'b1;
        ref_grant    = '0;
        ref_grant[s] = 1'b1;
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (!found_upper && !found_any && ref_slot_cand[s]) begin
        found_any    = 1'b1;
        ref_grant[s] = 1'b1;
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (ref_grant[s]) begin
        ref_port[search_port[s*PORT_W+:PORT_W]] = 1'b1;
        for (int a = s + 1; a < SLOTS; a++) ref_after[a] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Candidate stage
  // ==========================================================================
  // Candidates registered a cycle ahead must match those built from the
  // current summary, window and calendar, or an update was lost.
  a_pre_cand :
  assert property (@(posedge clk) disable iff (!rst_n)
    pre_cand_reg == (elig_reg & ~window2_reg & ~window3_reg))
  else $error("rp_sched_cal: port candidates %h stale", $sampled(pre_cand_reg));

  a_port_cand :
  assert property (@(posedge clk) disable iff (!rst_n) port_cand == ref_port_cand)
  else
    $error(
        "rp_sched_cal: port candidates %h, expected %h",
        $sampled(
            port_cand
        ),
        $sampled(
            ref_port_cand
        )
    );

  a_slot_cand :
  assert property (@(posedge clk) disable iff (!rst_n) slot_cand == ref_slot_cand)
  else
    $error(
        "rp_sched_cal: slot candidates %h, expected %h",
        $sampled(
            slot_cand
        ),
        $sampled(
            ref_slot_cand
        )
    );

  a_found :
  assert property (@(posedge clk) disable iff (!rst_n) cal_found == (|ref_slot_cand))
  else
    $error(
        "rp_sched_cal: search found %b, expected %b", $sampled(cal_found), $sampled(|ref_slot_cand)
    );

  // ==========================================================================
  // Search
  // ==========================================================================
  a_grant_slot :
  assert property (@(posedge clk) disable iff (!rst_n) cal_found |-> slot_grant == ref_grant)
  else
    $error("rp_sched_cal: slot %h taken, expected %h", $sampled(slot_grant), $sampled(ref_grant));

  a_grant_port :
  assert property (@(posedge clk) disable iff (!rst_n) cal_take |-> port_grant == ref_port)
  else
    $error("rp_sched_cal: port %h granted, expected %h", $sampled(port_grant), $sampled(ref_port));

  a_pointer :
  assert property (@(posedge clk) disable iff (!rst_n) cal_take |-> after_next == ref_after)
  else
    $error("rp_sched_cal: pointer mask %h, expected %h", $sampled(after_next), $sampled(ref_after));

  // ==========================================================================
  // Claims at a calendar load
  // ==========================================================================
  // The claims held at a load strobe and those of the old search's passes are
  // dropped in the two cycles after it, so no port holds a claim in the
  // second and third cycles after the strobe.
  a_claims_lapse_at_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_cal_load |-> ##2 claim_held == '0 ##1 claim_held == '0)
  else $error("rp_sched_cal: claims %h held after a calendar load", $sampled(claim_held));

endmodule

bind rp_sched_cal rp_sched_cal_chk #(
    .NUM_PORTS(NUM_PORTS),
    .PORT_W   (PORT_W)
) u_chk (.*);
