// ============================================================================
// rp_csr_count_chk.sv : per-queue counter assertions
// ============================================================================

module rp_csr_count_chk #(
    parameter int NUM_QUEUES    = 144,
    parameter int FIRST_INC_W   = 2,
    parameter int SECOND_INC_W  = 1,
    parameter int FIRST_PEND_W  = 9,
    parameter int SECOND_PEND_W = 8,
    parameter int QUEUE_W       = 8
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [ NUM_QUEUES*FIRST_INC_W-1:0] first_inc,
    input logic [NUM_QUEUES*SECOND_INC_W-1:0] second_inc,
    input logic                               read_en,
    input logic [                QUEUE_W-1:0] read_queue,
    input logic                               read_second,
    input logic [                       31:0] read_count,
    input logic                               clear_en,
    input logic [                QUEUE_W-1:0] clear_queue,
    input logic                               clear_second,
    input logic [             NUM_QUEUES-1:0] drain_here,
    input logic [                QUEUE_W-1:0] drain_queue,
    input logic                               port_drain,
    input logic                               ram_read,
    input logic                               ram_write
);

  localparam longint MAX_COUNT = 64'hFFFF_FFFF;

  // ==========================================================================
  // Reference counts
  // ==========================================================================
  // Counts as software sees them, and the increments not yet drained
  longint unsigned               count            [2][NUM_QUEUES];
  longint unsigned               pending          [2][NUM_QUEUES];
  logic                          check_reg;
  logic                          check_second_reg;
  logic            [QUEUE_W-1:0] check_queue_reg;

  function automatic longint unsigned inc_of(int kind, int queue);
    if (kind == 0) return longint'(first_inc[queue*FIRST_INC_W+:FIRST_INC_W]);
    return longint'(second_inc[queue*SECOND_INC_W+:SECOND_INC_W]);
  endfunction

  always_ff @(posedge clk) begin
    for (int kind = 0; kind < 2; kind++) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        automatic longint unsigned inc = inc_of(kind, queue);
        automatic
        bit
        cleared = clear_en && (clear_second == kind[0]) && (int'(clear_queue) == queue);
        automatic bit drained = drain_here[queue];
        if (!rst_n) begin
          count[kind][queue]   <= 0;
          pending[kind][queue] <= 0;
        end else if (cleared) begin
          count[kind][queue]   <= 0;
          pending[kind][queue] <= 0;
        end else begin
          count[kind][queue] <= (count[kind][queue] + inc > MAX_COUNT) ? MAX_COUNT :
              count[kind][queue] + inc;
          pending[kind][queue] <= drained ? inc : pending[kind][queue] + inc;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    check_reg        <= rst_n && read_en;
    check_second_reg <= read_second;
    check_queue_reg  <= read_queue;
  end

  // ==========================================================================
  // Register reads and pending counts
  // ==========================================================================
  a_read_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_reg |-> read_count == 32'(count[check_second_reg][check_queue_reg]))
  else
    $error(
        "rp_csr_count: queue %0d counter %0d read %0d, expected %0d",
        check_queue_reg,
        check_second_reg,
        read_count,
        count[check_second_reg][check_queue_reg]
    );

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        a_first_fits :
        assert (pending[0][queue] < (longint'(1) << FIRST_PEND_W))
        else $error("rp_csr_count: queue %0d first pending count overflows", queue);
        a_second_fits :
        assert (pending[1][queue] < (longint'(1) << SECOND_PEND_W))
        else $error("rp_csr_count: queue %0d second pending count overflows", queue);
      end
    end
  end

  // ==========================================================================
  // Drain pipeline
  // ==========================================================================
  a_drain_has_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_drain |-> pending[0][drain_queue] != 0 || pending[1][drain_queue] != 0)
  else $error("rp_csr_count: RAM read for queue %0d with nothing pending", drain_queue);

  a_ram_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ram_read && !ram_write)
  else $error("rp_csr_count: RAM enabled in reset");

endmodule

bind rp_csr_count rp_csr_count_chk #(
    .NUM_QUEUES   (NUM_QUEUES),
    .FIRST_INC_W  (FIRST_INC_W),
    .SECOND_INC_W (SECOND_INC_W),
    .FIRST_PEND_W (FIRST_PEND_W),
    .SECOND_PEND_W(SECOND_PEND_W),
    .QUEUE_W      (QUEUE_W)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .first_inc   (first_inc),
    .second_inc  (second_inc),
    .read_en     (read_en),
    .read_queue  (read_queue),
    .read_second (read_second),
    .read_count  (read_count),
    .clear_en    (clear_en),
    .clear_queue (clear_queue),
    .clear_second(clear_second),
    .drain_here  (drain_here),
    .drain_queue (drain_queue),
    .port_drain  (port_drain),
    .ram_read    (u_ram.read_en),
    .ram_write   (u_ram.write_en)
);
