// ============================================================================
// rp_lkp_out_chk.sv : result join and result FIFO assertions
// ============================================================================
`include "rp_lkp_defs.vh"

module rp_lkp_out_chk #(
    parameter int FIFO_DEPTH = 42,
    parameter int COUNT_W    = $clog2(FIFO_DEPTH + 1),
    parameter int RESULT_W   = 79
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_route_valid,
    input logic                     s_route_cmd,
    input logic [`RP_LKP_TAG_W-1:0] s_route_tag,
    input logic                     s_acl_valid,
    input logic                     s_acl_cmd,
    input logic                     join_lookup,
    input logic                     join_bubble,
    input logic [      COUNT_W-1:0] fifo_count,
    input logic                     m_result_valid,
    input logic                     m_result_ready,
    input logic [`RP_LKP_TAG_W-1:0] m_result_tag,
    input logic [     RESULT_W-1:0] pop_data,
    input logic                     credit_return,
    input logic                     cmd_done,
    input logic                     evt_result,
    input logic                     evt_route_miss,
    input logic                     evt_acl_hit,
    input logic                     evt_error
);

  logic pop;
  assign pop = m_result_valid && m_result_ready;

  // ==========================================================================
  // Join
  // ==========================================================================
  a_halves_together :
  assert property (@(posedge clk) disable iff (!rst_n) s_route_valid == s_acl_valid)
  else $error("rp_lkp_out: route valid %b and ACL valid %b", s_route_valid, s_acl_valid);

  a_same_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_route_valid && s_acl_valid |-> s_route_cmd == s_acl_cmd)
  else $error("rp_lkp_out: a lookup joined with a bubble");

  // ==========================================================================
  // Result FIFO
  // ==========================================================================
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= FIFO_DEPTH)
  else $error("rp_lkp_out: FIFO holds %0d of %0d", fifo_count, FIFO_DEPTH);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) join_lookup |-> fifo_count < FIFO_DEPTH)
  else $error("rp_lkp_out: result pushed into a full FIFO");

  a_stable_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_result_valid && !m_result_ready |=> m_result_valid && $stable(
      pop_data
  ))
  else $error("rp_lkp_out: m_result changed while stalled");

  // Results leave in the order their tags joined
  logic [`RP_LKP_TAG_W-1:0] order[$];

  always @(posedge clk)
    if (!rst_n) order.delete();
    else begin
      if (pop) begin
        a_in_order :
        assert (order.size() > 0 && order[0] == m_result_tag)
        else $error("rp_lkp_out: result tag %h out of order", m_result_tag);
        if (order.size() > 0) void'(order.pop_front());
      end
      if (join_lookup) order.push_back(s_route_tag);
    end

  // ==========================================================================
  // Credits, completions and events
  // ==========================================================================
  // $past in the first cycle after a reset of one cycle reads the reset
  // cycle, whose pop or join the reset drops, so that cycle is left out.
  logic first_cycle;

  always_ff @(posedge clk) first_cycle <= !rst_n;

  a_credit_per_pop :
  assert property (@(posedge clk) disable iff (!rst_n) !first_cycle |-> credit_return == $past(pop))
  else $error("rp_lkp_out: credit return does not follow a pop");

  a_done_per_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) !first_cycle |-> cmd_done == $past(
      join_bubble
  ))
  else $error("rp_lkp_out: completion does not follow a bubble");

  a_result_event :
  assert property (@(posedge clk) disable iff (!rst_n) !first_cycle |-> evt_result == $past(
      join_lookup
  ))
  else $error("rp_lkp_out: result event does not follow a join");

  a_event_with_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_route_miss || evt_acl_hit || evt_error |-> evt_result)
  else $error("rp_lkp_out: result qualifier without a result event");

endmodule

bind rp_lkp_out rp_lkp_out_chk #(
    .FIFO_DEPTH(FIFO_DEPTH),
    .COUNT_W   (COUNT_W),
    .RESULT_W  (RESULT_W)
) u_out_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_route_valid (s_route_valid),
    .s_route_cmd   (s_route_cmd),
    .s_route_tag   (s_route_tag),
    .s_acl_valid   (s_acl_valid),
    .s_acl_cmd     (s_acl_cmd),
    .join_lookup   (join_lookup),
    .join_bubble   (join_bubble),
    .fifo_count    (fifo_count),
    .m_result_valid(m_result_valid),
    .m_result_ready(m_result_ready),
    .m_result_tag  (m_result_tag),
    .pop_data      (pop_data),
    .credit_return (credit_return),
    .evt_route_miss(evt_route_miss),
    .evt_acl_hit   (evt_acl_hit),
    .evt_error     (evt_error),
    .cmd_done      (cmd_done),
    .evt_result    (evt_result)
);
