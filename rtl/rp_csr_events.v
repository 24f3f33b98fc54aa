// ============================================================================
// rp_csr_events.v : event counters, overflow flags and status reads
// ============================================================================
`include "rp_tm_defs.vh"

module rp_csr_events #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    clk,
    rst_n,
    setup_read,
    setup_addr,
    addr,
    write_ok,
    write_data,
    strobe_mask,
    hit_q_drops,
    hit_q_marks,
    hit_q_storms,
    hit_q_restores,
    count_hit,
    count_value,
    read_value,
    evt_q_drop,
    evt_q_flush_drop,
    evt_q_mark,
    evt_malformed,
    evt_lossless_drop,
    evt_copy_drop,
    evt_q_storm,
    evt_q_restore,
    evt_credit_overflow,
    stat_shared_used,
    stat_free_cells
);

  // The shared headers define more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  `include "rp_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // setup phase of a read, straight from the bus
  input wire setup_read;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [`RP_APB_ADDR_W-1:0] setup_addr;  // bits [1:0] ignored
  /* verilator lint_on UNUSEDSIGNAL */

  // decoded access
  input wire [`RP_APB_ADDR_W-1:0] addr;
  input wire write_ok;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [`RP_APB_DATA_W-1:0] write_data;  // only the port bits clear flags
  input wire [`RP_APB_DATA_W-1:0] strobe_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire hit_q_drops;
  input wire hit_q_marks;
  input wire hit_q_storms;
  input wire hit_q_restores;
  output wire count_hit;
  output wire [`RP_APB_DATA_W-1:0] count_value;
  output reg [`RP_APB_DATA_W-1:0] read_value;

  // events and status
  input wire [NUM_QUEUES-1:0] evt_q_drop;
  input wire [NUM_QUEUES-1:0] evt_q_flush_drop;
  input wire [NUM_QUEUES-1:0] evt_q_mark;
  input wire evt_malformed;
  input wire evt_lossless_drop;
  input wire evt_copy_drop;
  input wire [NUM_QUEUES-1:0] evt_q_storm;
  input wire [NUM_QUEUES-1:0] evt_q_restore;
  input wire [NUM_PORTS-1:0] evt_credit_overflow;
  input wire [CNT_W-1:0] stat_shared_used;
  input wire [CNT_W-1:0] stat_free_cells;

  localparam DATA_W = `RP_APB_DATA_W;
  localparam COUNT_W = 32;

  wire [     GQ_W-1:0] queue_select = addr[GQ_W+1:2];

  // ==========================================================================
  // Credit overflow flags
  // ==========================================================================
  reg  [NUM_PORTS-1:0] credit_ovf_reg;
  wire [NUM_PORTS-1:0] credit_ovf_next;
  wire                 credit_ovf_en;
  wire                 credit_ovf_write;

  // A credit overflow in the cycle of a clearing write stays set
  assign credit_ovf_write = write_ok & (addr == ADDR_CREDIT_OVF);
  assign credit_ovf_next  = (credit_ovf_reg & ~({NUM_PORTS{credit_ovf_write}} &
                            write_data[NUM_PORTS-1:0] & strobe_mask[NUM_PORTS-1:0])) |
                            evt_credit_overflow;
  assign credit_ovf_en = credit_ovf_write | (|evt_credit_overflow);

  always @(posedge clk) begin
    if (!rst_n) credit_ovf_reg <= {NUM_PORTS{1'b0}};
    else if (credit_ovf_en) credit_ovf_reg <= credit_ovf_next;
  end

  // ==========================================================================
  // Queue counters
  // ==========================================================================
  // Drops and marks share one RAM word per queue, storms and restores
  // another. A read gives its queue to the RAM in the setup phase, straight
  // from the bus, so that the count is ready in the access cycle.
  wire [             5:0] setup_block;
  wire [             7:0] setup_queue;
  wire                    setup_in_range;
  wire                    setup_traffic;
  wire                    setup_watchdog;
  wire                    count_read;
  wire [        GQ_W-1:0] count_queue;
  wire [NUM_QUEUES*2-1:0] drop_inc;
  wire [     COUNT_W-1:0] traffic_count;
  wire [     COUNT_W-1:0] watchdog_count;

  assign setup_block = setup_addr[15:10];
  assign setup_queue = setup_addr[9:2];
  assign setup_in_range = ({24'd0, setup_queue} < NUM_QUEUES);
  assign count_read = rst_n & setup_read & setup_in_range;
  assign setup_traffic = count_read & ((setup_block == BLOCK_Q_DROPS) |
      (setup_block == BLOCK_Q_MARKS));
  assign setup_watchdog = count_read & ((setup_block == BLOCK_Q_STORMS) |
      (setup_block == BLOCK_Q_RESTORES));
  assign count_queue = setup_queue[GQ_W-1:0];

  // Counter reads bypass the register mux, which also feeds the strobe merge
  assign count_hit = hit_q_drops | hit_q_marks | hit_q_storms | hit_q_restores;
  assign count_value = (hit_q_drops | hit_q_marks) ? traffic_count : watchdog_count;

  // Admission drops and drop-mode append drops can meet in one cycle
  genvar queue;
  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_drop_inc
      assign drop_inc[queue*2+:2] = {
        evt_q_drop[queue] & evt_q_flush_drop[queue], evt_q_drop[queue] ^ evt_q_flush_drop[queue]
      };
    end
  endgenerate

  rp_csr_count #(
      .NUM_QUEUES (NUM_QUEUES),
      .FIRST_RATE (2),
      .SECOND_RATE(1)
  ) u_traffic (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_inc   (drop_inc),
      .second_inc  (evt_q_mark),
      .read_en     (setup_traffic),
      .read_queue  (count_queue),
      .read_second (setup_block == BLOCK_Q_MARKS),
      .read_count  (traffic_count),
      .clear_en    (write_ok & (hit_q_drops | hit_q_marks)),
      .clear_queue (queue_select),
      .clear_second(hit_q_marks)
  );

  rp_csr_count #(
      .NUM_QUEUES (NUM_QUEUES),
      .FIRST_RATE (1),
      .SECOND_RATE(1)
  ) u_watchdog (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_inc   (evt_q_storm),
      .second_inc  (evt_q_restore),
      .read_en     (setup_watchdog),
      .read_queue  (count_queue),
      .read_second (setup_block == BLOCK_Q_RESTORES),
      .read_count  (watchdog_count),
      .clear_en    (write_ok & (hit_q_storms | hit_q_restores)),
      .clear_queue (queue_select),
      .clear_second(hit_q_restores)
  );

  // ==========================================================================
  // Block counters
  // ==========================================================================
  wire [COUNT_W-1:0] malformed_count;
  wire [COUNT_W-1:0] lossless_drops_count;
  wire [COUNT_W-1:0] copy_drops_count;

  rp_csr_counter #(
      .WIDTH(COUNT_W),
      .INC_W(1)
  ) u_malformed (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (evt_malformed),
      .clear(write_ok & (addr == ADDR_MALFORMED)),
      .count(malformed_count)
  );

  rp_csr_counter #(
      .WIDTH(COUNT_W),
      .INC_W(1)
  ) u_lossless_drops (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (evt_lossless_drop),
      .clear(write_ok & (addr == ADDR_LOSSLESS_DROPS)),
      .count(lossless_drops_count)
  );

  rp_csr_counter #(
      .WIDTH(COUNT_W),
      .INC_W(1)
  ) u_copy_drops (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (evt_copy_drop),
      .clear(write_ok & (addr == ADDR_COPY_DROPS)),
      .count(copy_drops_count)
  );

  // ==========================================================================
  // Read data
  // ==========================================================================
  always @(*) begin
    read_value = {DATA_W{1'b0}};
    case (addr)
      ADDR_MALFORMED:      read_value = malformed_count;
      ADDR_LOSSLESS_DROPS: read_value = lossless_drops_count;
      ADDR_COPY_DROPS:     read_value = copy_drops_count;
      ADDR_CREDIT_OVF:     read_value = {{(DATA_W - NUM_PORTS) {1'b0}}, credit_ovf_reg};
      ADDR_SHARED_USED:    read_value = {{(DATA_W - CNT_W) {1'b0}}, stat_shared_used};
      ADDR_FREE_CELLS:     read_value = {{(DATA_W - CNT_W) {1'b0}}, stat_free_cells};
      default:             read_value = {DATA_W{1'b0}};
    endcase
  end

endmodule
