// ============================================================================
// rp_csr.v : APB4 slave, address decode and read data
// ============================================================================
`include "rp_tm_defs.vh"

module rp_csr #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096,
    parameter BUILD           = `RP_BUILD_A
) (
    clk,
    rst_n,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    cfg_lossless_mask,
    cfg_prio_map,
    cfg_shared_size,
    cfg_prof_min,
    cfg_prof_hdrm,
    cfg_prof_xoff,
    cfg_prof_xon,
    cfg_pg_prof,
    cfg_q_alpha,
    cfg_q_mark,
    cfg_copy_reserve,
    cfg_copy_xoff,
    cfg_copy_xon,
    cfg_cal_port,
    cfg_cal_len,
    cfg_cal_load,
    cfg_q_quantum,
    cfg_g_quantum,
    cfg_apply,
    cfg_wd_enable,
    cfg_wd_detect,
    cfg_wd_restore,
    cfg_wd_timebase,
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

  // register bus
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [`RP_APB_ADDR_W-1:0] s_apb_paddr;  // bits [1:0] ignored
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [`RP_APB_DATA_W-1:0] s_apb_pwdata;
  input wire [3:0] s_apb_pstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] s_apb_pprot;  // accepted and ignored
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [`RP_APB_DATA_W-1:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;

  // configuration
  output wire [`RP_NUM_PRIO-1:0] cfg_lossless_mask;
  output wire [QUEUES_PER_PORT*`RP_PRIO_W-1:0] cfg_prio_map;
  output wire [CNT_W-1:0] cfg_shared_size;
  output wire [`RP_NUM_PROFILES*CNT_W-1:0] cfg_prof_min;
  output wire [`RP_NUM_PROFILES*CNT_W-1:0] cfg_prof_hdrm;
  output wire [`RP_NUM_PROFILES*CNT_W-1:0] cfg_prof_xoff;
  output wire [`RP_NUM_PROFILES*CNT_W-1:0] cfg_prof_xon;
  output wire [NUM_PG*`RP_PROF_W-1:0] cfg_pg_prof;
  output wire [NUM_QUEUES*`RP_ALPHA_W-1:0] cfg_q_alpha;
  output wire [NUM_QUEUES*CNT_W-1:0] cfg_q_mark;
  output wire [COPY_CNT_W-1:0] cfg_copy_reserve;
  output wire [COPY_CNT_W-1:0] cfg_copy_xoff;
  output wire [COPY_CNT_W-1:0] cfg_copy_xon;
  output wire [`RP_CAL_SLOTS*PORT_W-1:0] cfg_cal_port;
  output wire [`RP_CAL_W:0] cfg_cal_len;
  output wire cfg_cal_load;
  output wire [NUM_QUEUES*`RP_QUANTUM_W-1:0] cfg_q_quantum;
  output wire [NUM_GROUPS*`RP_QUANTUM_W-1:0] cfg_g_quantum;
  output wire [NUM_PORTS-1:0] cfg_apply;
  output wire cfg_wd_enable;
  output wire [`RP_WD_TIME_W-1:0] cfg_wd_detect;
  output wire [`RP_WD_TIME_W-1:0] cfg_wd_restore;
  output wire [`RP_WD_BASE_W-1:0] cfg_wd_timebase;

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
  localparam ADDR_W = `RP_APB_ADDR_W;

  // ==========================================================================
  // Bus control
  // ==========================================================================
  // The address is taken in the setup phase and the access is performed in
  // the first access cycle, with PREADY one cycle later.
  reg  [ADDR_W-1:0] addr_reg;
  reg               setup_seen_reg;
  reg               pready_reg;
  reg               pslverr_reg;
  reg  [DATA_W-1:0] prdata_reg;
  wire              bus_setup;
  wire              bus_access;
  wire              bus_write;
  wire              bus_read;
  wire [DATA_W-1:0] strobe_mask;
  wire [DATA_W-1:0] read_value;
  wire [DATA_W-1:0] count_value;
  wire              count_hit;
  reg               addr_mapped_reg;
  reg               addr_read_only_reg;
  wire              access_error;
  wire              write_ok;

  assign bus_setup = s_apb_psel & ~s_apb_penable;
  assign bus_access = s_apb_psel & s_apb_penable & ~pready_reg;
  assign bus_write = bus_access & s_apb_pwrite;
  assign bus_read = bus_access & ~s_apb_pwrite;
  assign access_error = ~addr_mapped_reg | (s_apb_pwrite & addr_read_only_reg) | ~setup_seen_reg;
  assign write_ok = bus_write & ~access_error;
  assign strobe_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };

  always @(posedge clk) begin
    if (!rst_n) addr_reg <= {ADDR_W{1'b0}};
    else if (bus_setup) addr_reg <= {s_apb_paddr[ADDR_W-1:2], 2'b00};
  end

  // An access whose setup phase fell in reset is refused
  always @(posedge clk) begin
    if (!rst_n) setup_seen_reg <= 1'b0;
    else if (bus_setup | setup_seen_reg) setup_seen_reg <= bus_setup;
  end

  always @(posedge clk) begin
    if (!rst_n) pready_reg <= 1'b0;
    else if (bus_access | pready_reg) pready_reg <= bus_access;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pslverr_reg <= 1'b0;
      prdata_reg  <= {DATA_W{1'b0}};
    end else if (bus_access) begin
      pslverr_reg <= access_error;
      prdata_reg  <= (bus_read & ~access_error) ? (count_hit ? count_value : read_value) :
          {DATA_W{1'b0}};
    end
  end

  assign s_apb_pready  = pready_reg;
  assign s_apb_pslverr = pready_reg & pslverr_reg;
  assign s_apb_prdata  = prdata_reg;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  // The decode works on the setup-phase address and its flags are loaded
  // with addr_reg, so the access cycle starts from flops. The reset values
  // are the decode of address 0.
  localparam HIT_W = 12;

  wire [ADDR_W-1:0] setup_addr = {s_apb_paddr[ADDR_W-1:2], 2'b00};
  wire [       5:0] slot_index = setup_addr[7:2];
  wire [       7:0] port_index = setup_addr[9:2];
  wire [       8:0] group_index = setup_addr[10:2];
  wire [       7:0] queue_index = setup_addr[9:2];
  wire              hit_queue = ({24'd0, queue_index} < NUM_QUEUES);
  wire [ HIT_W-1:0] setup_hits;
  reg               setup_mapped;
  reg               setup_read_only;

  assign setup_hits = {
    (setup_addr[15:6] == BLOCK_PROFILE),
    (setup_addr[15:8] == PAGE_PRIO_MAP) & ({26'd0, slot_index} < QUEUES_PER_PORT),
    (setup_addr[15:8] == PAGE_CAL_SLOT),
    (setup_addr[15:10] == BLOCK_PG_PROFILE) & ({24'd0, port_index} < NUM_PORTS),
    (setup_addr[15:11] == BLOCK_G_QUANTUM) & ({23'd0, group_index} < NUM_GROUPS),
    (setup_addr[15:10] == BLOCK_Q_QUANTUM) & hit_queue,
    (setup_addr[15:10] == BLOCK_Q_ALPHA) & hit_queue,
    (setup_addr[15:10] == BLOCK_Q_MARK) & hit_queue,
    (setup_addr[15:10] == BLOCK_Q_DROPS) & hit_queue,
    (setup_addr[15:10] == BLOCK_Q_MARKS) & hit_queue,
    (setup_addr[15:10] == BLOCK_Q_STORMS) & hit_queue,
    (setup_addr[15:10] == BLOCK_Q_RESTORES) & hit_queue
  };

  always @(*) begin
    setup_read_only = 1'b0;
    case (setup_addr)
      ADDR_ID, ADDR_SIZES, ADDR_SHARED_USED, ADDR_FREE_CELLS: begin
        setup_mapped    = 1'b1;
        setup_read_only = 1'b1;
      end
      ADDR_LOSSLESS, ADDR_SHARED_SIZE, ADDR_WD_CTRL, ADDR_WD_DETECT, ADDR_WD_RESTORE,
      ADDR_WD_TIMEBASE, ADDR_COPY_RESERVE, ADDR_COPY_XOFF, ADDR_COPY_XON, ADDR_CAL_LEN,
      ADDR_APPLY, ADDR_MALFORMED, ADDR_LOSSLESS_DROPS, ADDR_COPY_DROPS, ADDR_CREDIT_OVF:
      setup_mapped = 1'b1;
      default: setup_mapped = |setup_hits;
    endcase
  end

  reg [HIT_W-1:0] hit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hit_reg            <= {HIT_W{1'b0}};
      addr_mapped_reg    <= 1'b1;
      addr_read_only_reg <= 1'b1;
    end else if (bus_setup) begin
      hit_reg            <= setup_hits;
      addr_mapped_reg    <= setup_mapped;
      addr_read_only_reg <= setup_read_only;
    end
  end

  wire hit_profile;
  wire hit_prio_map;
  wire hit_cal_slot;
  wire hit_pg_profile;
  wire hit_g_quantum;
  wire hit_q_quantum;
  wire hit_q_alpha;
  wire hit_q_mark;
  wire hit_q_drops;
  wire hit_q_marks;
  wire hit_q_storms;
  wire hit_q_restores;

  assign {
    hit_profile,
    hit_prio_map,
    hit_cal_slot,
    hit_pg_profile,
    hit_g_quantum,
    hit_q_quantum,
    hit_q_alpha,
    hit_q_mark,
    hit_q_drops,
    hit_q_marks,
    hit_q_storms,
    hit_q_restores
  } = hit_reg;

  // ==========================================================================
  // Configuration registers
  // ==========================================================================
  wire [DATA_W-1:0] config_value;

  rp_csr_config #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES),
      .BUILD          (BUILD)
  ) u_config (
      .clk              (clk),
      .rst_n            (rst_n),
      .addr             (addr_reg),
      .write_ok         (write_ok),
      .write_data       (s_apb_pwdata),
      .strobe_mask      (strobe_mask),
      .hit_profile      (hit_profile),
      .hit_prio_map     (hit_prio_map),
      .hit_cal_slot     (hit_cal_slot),
      .hit_pg_profile   (hit_pg_profile),
      .hit_g_quantum    (hit_g_quantum),
      .hit_q_quantum    (hit_q_quantum),
      .hit_q_alpha      (hit_q_alpha),
      .hit_q_mark       (hit_q_mark),
      .read_value       (config_value),
      .cfg_lossless_mask(cfg_lossless_mask),
      .cfg_prio_map     (cfg_prio_map),
      .cfg_shared_size  (cfg_shared_size),
      .cfg_prof_min     (cfg_prof_min),
      .cfg_prof_hdrm    (cfg_prof_hdrm),
      .cfg_prof_xoff    (cfg_prof_xoff),
      .cfg_prof_xon     (cfg_prof_xon),
      .cfg_pg_prof      (cfg_pg_prof),
      .cfg_q_alpha      (cfg_q_alpha),
      .cfg_q_mark       (cfg_q_mark),
      .cfg_copy_reserve (cfg_copy_reserve),
      .cfg_copy_xoff    (cfg_copy_xoff),
      .cfg_copy_xon     (cfg_copy_xon),
      .cfg_cal_port     (cfg_cal_port),
      .cfg_cal_len      (cfg_cal_len),
      .cfg_cal_load     (cfg_cal_load),
      .cfg_q_quantum    (cfg_q_quantum),
      .cfg_g_quantum    (cfg_g_quantum),
      .cfg_apply        (cfg_apply),
      .cfg_wd_enable    (cfg_wd_enable),
      .cfg_wd_detect    (cfg_wd_detect),
      .cfg_wd_restore   (cfg_wd_restore),
      .cfg_wd_timebase  (cfg_wd_timebase)
  );

  // ==========================================================================
  // Counters and status
  // ==========================================================================
  wire [DATA_W-1:0] event_value;

  rp_csr_events #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_events (
      .clk                (clk),
      .rst_n              (rst_n),
      .setup_read         (bus_setup & ~s_apb_pwrite),
      .setup_addr         (s_apb_paddr),
      .addr               (addr_reg),
      .write_ok           (write_ok),
      .write_data         (s_apb_pwdata),
      .strobe_mask        (strobe_mask),
      .hit_q_drops        (hit_q_drops),
      .hit_q_marks        (hit_q_marks),
      .hit_q_storms       (hit_q_storms),
      .hit_q_restores     (hit_q_restores),
      .count_hit          (count_hit),
      .count_value        (count_value),
      .read_value         (event_value),
      .evt_q_drop         (evt_q_drop),
      .evt_q_flush_drop   (evt_q_flush_drop),
      .evt_q_mark         (evt_q_mark),
      .evt_malformed      (evt_malformed),
      .evt_lossless_drop  (evt_lossless_drop),
      .evt_copy_drop      (evt_copy_drop),
      .evt_q_storm        (evt_q_storm),
      .evt_q_restore      (evt_q_restore),
      .evt_credit_overflow(evt_credit_overflow),
      .stat_shared_used   (stat_shared_used),
      .stat_free_cells    (stat_free_cells)
  );

  // The two read values are zero outside their own addresses
  assign read_value = config_value | event_value;

endmodule
