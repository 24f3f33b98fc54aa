// ============================================================================
// rp_lkp_upd_chk.sv : command queue order and occupancy assertions
// ============================================================================
`include "rp_lkp_defs.vh"

module rp_lkp_upd_chk #(
    parameter int QUEUE_DEPTH = 4
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             push_valid,
    input logic                             push_ready,
    input logic [         `RP_LKP_OP_W-1:0] push_op,
    input logic [        `RP_LKP_RAM_W-1:0] push_ram,
    input logic [      `RP_LKP_TADDR_W-1:0] push_addr,
    input logic [       `RP_LKP_SLOT_W-1:0] stage_data,
    input logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count,
    input logic                             commit_queued,
    input logic                             cmd_valid,
    input logic                             cmd_launch,
    input logic [         `RP_LKP_OP_W-1:0] cmd_op,
    input logic [        `RP_LKP_RAM_W-1:0] cmd_ram,
    input logic [      `RP_LKP_TADDR_W-1:0] cmd_addr,
    input logic [       `RP_LKP_SLOT_W-1:0] cmd_data
);

  localparam int ENTRY_W = `RP_LKP_OP_W + `RP_LKP_RAM_W + `RP_LKP_TADDR_W + `RP_LKP_SLOT_W;

  // ==========================================================================
  // Reference queue
  // ==========================================================================
  logic [ENTRY_W-1:0] queue      [$];
  logic               push;
  logic               pop;
  logic               head_match;
  logic               has_commit;
  int                 size;

  assign push = push_valid && push_ready;
  assign pop  = cmd_launch && cmd_valid;
  assign size = queue.size();

  always_comb begin
    head_match = 1'b0;
    has_commit = 1'b0;
    if (queue.size() != 0) head_match = queue[0] === {cmd_op, cmd_ram, cmd_addr, cmd_data};
    foreach (queue[i]) begin
      if (queue[i][ENTRY_W-1-:`RP_LKP_OP_W] == `RP_LKP_OP_COMMIT) has_commit = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue.delete();
    end else begin
      if (pop && queue.size() != 0) void'(queue.pop_front());
      if (push) queue.push_back({push_op, push_ram, push_addr, stage_data});
    end
  end

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(queue_count) <= QUEUE_DEPTH)
  else $error("rp_lkp_upd: queue count %0d", $sampled(queue_count));

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(queue_count) == size)
  else $error("rp_lkp_upd: queue count %0d, expected %0d", $sampled(queue_count), $sampled(size));

  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid == (size != 0))
  else $error("rp_lkp_upd: cmd_valid %0d with %0d entries", $sampled(cmd_valid), $sampled(size));

  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (size < QUEUE_DEPTH))
  else $error("rp_lkp_upd: push_ready %0d with %0d entries", $sampled(push_ready), $sampled(size));

  a_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid && size == QUEUE_DEPTH |->
      !push_ready)
  else $error("rp_lkp_upd: push into a full queue");

  // ==========================================================================
  // Order and contents
  // ==========================================================================
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> head_match)
  else $error("rp_lkp_upd: queue head differs from the oldest command");

  a_commit_queued :
  assert property (@(posedge clk) disable iff (!rst_n) commit_queued == has_commit)
  else
    $error(
        "rp_lkp_upd: commit_queued %0d, expected %0d", $sampled(commit_queued), $sampled(has_commit)
    );

endmodule

bind rp_lkp_upd rp_lkp_upd_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .push_valid   (push_valid),
    .push_ready   (push_ready),
    .push_op      (push_op),
    .push_ram     (push_ram),
    .push_addr    (push_addr),
    .stage_data   (stage_reg[`RP_LKP_SLOT_W-1:0]),
    .queue_count  (queue_count),
    .commit_queued(commit_queued),
    .cmd_valid    (cmd_valid),
    .cmd_launch   (cmd_launch),
    .cmd_op       (cmd_op),
    .cmd_ram      (cmd_ram),
    .cmd_addr     (cmd_addr),
    .cmd_data     (cmd_data)
);
