// ============================================================================
// rp_tm.sv : gate-level stand-in for the top level
// ============================================================================

`include "rp_tm_defs.vh"

module rp_tm #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096,
    parameter BUILD           = `RP_BUILD_A
) (
    input wire clk,
    input wire rst_n,

    input  wire                              s_enq_valid,
    output wire                              s_enq_ready,
    input  wire [             `RP_LEN_W-1:0] s_enq_length,
    input  wire [     $clog2(NUM_PORTS)-1:0] s_enq_port,
    input  wire [            `RP_PRIO_W-1:0] s_enq_prio,
    input  wire [(1<<$clog2(NUM_PORTS))-1:0] s_enq_dest,
    input  wire [        `RP_QUEUE_IN_W-1:0] s_enq_queue,

    output wire                         m_grant_valid,
    input  wire                         m_grant_ready,
    output wire [$clog2(NUM_CELLS)-1:0] m_grant_cell,
    output wire                         m_grant_first,
    output wire                         m_grant_last,
    output wire                         m_grant_drop,

    output wire                               m_deq_valid,
    input  wire                               m_deq_ready,
    output wire [      $clog2(NUM_CELLS)-1:0] m_deq_cell,
    output wire [      $clog2(NUM_PORTS)-1:0] m_deq_port,
    output wire [$clog2(QUEUES_PER_PORT)-1:0] m_deq_queue,
    output wire                               m_deq_first,
    output wire                               m_deq_last,
    output wire [            `RP_BYTES_W-1:0] m_deq_bytes,
    output wire                               m_deq_mark,

    input  wire [             NUM_PORTS-1:0] credit_return,
    input  wire [NUM_PORTS*`RP_NUM_PRIO-1:0] pause_rx,
    output wire [NUM_PORTS*`RP_NUM_PRIO-1:0] xoff_tx,
    output wire                              stat_sched_eval,

    input  wire                      s_apb_psel,
    input  wire                      s_apb_penable,
    input  wire                      s_apb_pwrite,
    input  wire [`RP_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`RP_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [               3:0] s_apb_pstrb,
    input  wire [               2:0] s_apb_pprot,
    output wire [`RP_APB_DATA_W-1:0] s_apb_prdata,
    output wire                      s_apb_pready,
    output wire                      s_apb_pslverr
);

  localparam NUM_QUEUES = NUM_PORTS * QUEUES_PER_PORT;

  // ==========================================================================
  // Build check
  // ==========================================================================
  // The netlist is build A, so any other parameter set is refused.
  initial begin
    if (NUM_PORTS != 18 || QUEUES_PER_PORT != 8 || CLASS_GROUPS != 4 || NUM_CELLS != 16384 ||
        COPY_ENTRIES != 4096 || BUILD != `RP_BUILD_A) begin
      $fatal(1, "gate-level rp_tm holds build A only");
    end
  end

  // ==========================================================================
  // Netlist
  // ==========================================================================
  rp_tm_gates u_gates (.*);

  // ==========================================================================
  // Internal probes
  // ==========================================================================
  // Some top-level tests read nets inside the block, which the flat netlist
  // does not keep. They read X here, so such a test cannot pass at gate level.
  wire                  app_valid = 1'bx;
  wire                  app_ready = 1'bx;
  wire                  pkt_valid = 1'bx;
  wire                  evt_malformed = 1'bx;
  wire [ NUM_PORTS-1:0] cfg_apply = {NUM_PORTS{1'bx}};
  wire [NUM_QUEUES-1:0] q_dropmode = {NUM_QUEUES{1'bx}};

  rp_gls_pfcwd u_pfcwd ();

endmodule
