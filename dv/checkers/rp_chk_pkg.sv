// ============================================================================
// rp_chk_pkg.sv : channel properties shared by the checkers
// ============================================================================

package rp_chk_pkg;

  // Each assertion supplies the clock and the reset disable.
  // verilog_format: off

  // Request held with its payload until taken
  property p_hold(valid, ready, payload);
    valid && !ready |=> valid && $stable(payload);
  endproperty

  // Read answered two cycles after it is taken
  property p_answer(take, rsp_valid);
    take |-> ##2 rsp_valid;
  endproperty

  // Answer only for a read taken two cycles before
  property p_asked(take, rsp_valid);
    rsp_valid |-> $past(take, 2);
  endproperty

  // verilog_format: on

endpackage
