// ============================================================================
// rp_csr_config.v : configuration registers and their read data
// ============================================================================
`include "rp_tm_defs.vh"

module rp_csr_config #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096,
    parameter BUILD           = `RP_BUILD_A
) (
    clk,
    rst_n,
    addr,
    write_ok,
    write_data,
    strobe_mask,
    hit_profile,
    hit_prio_map,
    hit_cal_slot,
    hit_pg_profile,
    hit_g_quantum,
    hit_q_quantum,
    hit_q_alpha,
    hit_q_mark,
    read_value,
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
    cfg_wd_timebase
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

  // decoded access
  input wire [`RP_APB_ADDR_W-1:0] addr;
  input wire [`RP_APB_DATA_W-1:0] write_data;
  input wire write_ok;
  input wire [`RP_APB_DATA_W-1:0] strobe_mask;
  input wire hit_profile;
  input wire hit_prio_map;
  input wire hit_cal_slot;
  input wire hit_pg_profile;
  input wire hit_g_quantum;
  input wire hit_q_quantum;
  input wire hit_q_alpha;
  input wire hit_q_mark;
  output reg [`RP_APB_DATA_W-1:0] read_value;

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

  localparam DATA_W = `RP_APB_DATA_W;
  localparam QUANTUM_W = `RP_QUANTUM_W;
  localparam PG_PROF_W = `RP_NUM_PRIO * `RP_PROF_W;
  localparam GROUP_SEL_W = $clog2(NUM_GROUPS);
  localparam PORT_SLOTS = 1 << PORT_W;
  localparam GROUP_SLOTS = 1 << GROUP_SEL_W;
  localparam QUEUE_SLOTS = 1 << GQ_W;

  // ==========================================================================
  // Reset values
  // ==========================================================================
  localparam IS_FORMAL = (BUILD == `RP_BUILD_FORMAL);
  localparam LOSSLESS_PER_PORT = 2;

  localparam [DATA_W-1:0] ID_VALUE = 32'h5250_5400 + BUILD;
  localparam [`RP_NUM_PRIO-1:0] RESET_LOSSLESS = 8'h18;
  localparam RESET_MIN = IS_FORMAL ? 0 : 8;
  localparam RESET_HDRM = IS_FORMAL ? 2 : 80;
  localparam RESET_XOFF = IS_FORMAL ? 4 : 256;
  localparam RESET_XON = IS_FORMAL ? 2 : 192;
  localparam RESET_SHARED = NUM_CELLS - NUM_PORTS * `RP_NUM_PRIO * RESET_MIN
                            - NUM_PORTS * LOSSLESS_PER_PORT * RESET_HDRM;
  localparam RESET_COPY_RESERVE = IS_FORMAL ? 1 : 64;
  localparam RESET_COPY_XOFF = IS_FORMAL ? 2 : 256;
  localparam RESET_COPY_XON = IS_FORMAL ? 4 : 512;
  localparam RESET_TIMEBASE = IS_FORMAL ? 1 : 384;
  localparam RESET_DETECT = IS_FORMAL ? 4 : 100;
  localparam RESET_RESTORE = IS_FORMAL ? 8 : 200;
  localparam RESET_QUANTUM = 9216;
  localparam RESET_ALPHA = 5;
  localparam RESET_MARK = NUM_CELLS;

  // Lossless priorities 3 and 4 select profile 1, the others profile 0
  localparam [PG_PROF_W-1:0] RESET_PG_PROFILE = 16'h0140;

  // Build A calendar: 2 slots for each 10 GbE port, 5 for each 25 GbE port
  localparam FAST_PORTS = 2;
  localparam FAST_SLOTS_PER_PORT = 5;
  localparam SLOW_SLOTS_PER_PORT = 2;
  localparam FAST_SLOTS = FAST_PORTS * FAST_SLOTS_PER_PORT;
  localparam SLOW_PORTS = NUM_PORTS - FAST_PORTS;
  localparam CAL_LEN_A = SLOW_PORTS * SLOW_SLOTS_PER_PORT + FAST_SLOTS;
  localparam RESET_CAL_LEN = (BUILD == `RP_BUILD_A) ? CAL_LEN_A : NUM_PORTS;

  // Fast-port slots fall where the running share slot * 10 / 42 steps up,
  // so both port classes are spread evenly over the calendar.
  function integer cal_reset_port;
    input integer slot;
    integer fast_before;
    integer fast_here;
    begin
      fast_before = (slot * FAST_SLOTS) / CAL_LEN_A;
      fast_here   = ((slot + 1) * FAST_SLOTS) / CAL_LEN_A - fast_before;
      if (slot >= RESET_CAL_LEN) cal_reset_port = 0;
      else if (BUILD != `RP_BUILD_A) cal_reset_port = slot;
      else if (fast_here != 0) cal_reset_port = SLOW_PORTS + (fast_before % FAST_PORTS);
      else cal_reset_port = (slot - fast_before) % SLOW_PORTS;
    end
  endfunction

  function integer prio_reset;
    input integer queue;
    begin
      prio_reset = (queue * `RP_NUM_PRIO) / QUEUES_PER_PORT;
    end
  endfunction

  // ==========================================================================
  // Array indexes
  // ==========================================================================
  wire [GQ_W-1:0] queue_select;
  wire [     1:0] profile_index;
  wire [     1:0] profile_field;
  wire [     5:0] slot_index;
  wire [     7:0] port_index;
  wire [     8:0] group_index;
  wire [     7:0] queue_index;

  assign profile_index = addr[5:4];
  assign profile_field = addr[3:2];
  assign slot_index = addr[7:2];
  assign port_index = addr[9:2];
  assign group_index = addr[10:2];
  assign queue_index = addr[9:2];
  assign queue_select = queue_index[GQ_W-1:0];

  // Byte strobes merge the write data into the addressed register's value
  wire [DATA_W-1:0] write_word;

  assign write_word = (read_value & ~strobe_mask) | (write_data & strobe_mask);

  // ==========================================================================
  // Scalar configuration
  // ==========================================================================
  reg  [ `RP_NUM_PRIO-1:0] lossless_reg;
  reg  [        CNT_W-1:0] shared_size_reg;
  reg                      wd_enable_reg;
  reg  [`RP_WD_TIME_W-1:0] wd_detect_reg;
  reg  [`RP_WD_TIME_W-1:0] wd_restore_reg;
  reg  [`RP_WD_BASE_W-1:0] wd_timebase_reg;
  reg  [   COPY_CNT_W-1:0] copy_reserve_reg;
  reg  [   COPY_CNT_W-1:0] copy_xoff_reg;
  reg  [   COPY_CNT_W-1:0] copy_xon_reg;
  reg  [      `RP_CAL_W:0] cal_len_reg;
  reg  [    NUM_PORTS-1:0] apply_reg;

  wire [       DATA_W-1:0] lossless_word;
  wire [       DATA_W-1:0] shared_size_word;
  wire [       DATA_W-1:0] wd_ctrl_word;
  wire [       DATA_W-1:0] wd_detect_word;
  wire [       DATA_W-1:0] wd_restore_word;
  wire [       DATA_W-1:0] wd_timebase_word;
  wire [       DATA_W-1:0] copy_reserve_word;
  wire [       DATA_W-1:0] copy_xoff_word;
  wire [       DATA_W-1:0] copy_xon_word;
  wire [       DATA_W-1:0] cal_len_word;
  wire [       DATA_W-1:0] sizes_word;
  wire [       DATA_W-1:0] apply_word;
  wire                     apply_write;

  assign lossless_word     = {{(DATA_W - `RP_NUM_PRIO) {1'b0}}, lossless_reg};
  assign shared_size_word  = {{(DATA_W - CNT_W) {1'b0}}, shared_size_reg};
  assign wd_ctrl_word      = {{(DATA_W - 1) {1'b0}}, wd_enable_reg};
  assign wd_detect_word    = {{(DATA_W - `RP_WD_TIME_W) {1'b0}}, wd_detect_reg};
  assign wd_restore_word   = {{(DATA_W - `RP_WD_TIME_W) {1'b0}}, wd_restore_reg};
  assign wd_timebase_word  = {{(DATA_W - `RP_WD_BASE_W) {1'b0}}, wd_timebase_reg};
  assign copy_reserve_word = {{(DATA_W - COPY_CNT_W) {1'b0}}, copy_reserve_reg};
  assign copy_xoff_word    = {{(DATA_W - COPY_CNT_W) {1'b0}}, copy_xoff_reg};
  assign copy_xon_word     = {{(DATA_W - COPY_CNT_W) {1'b0}}, copy_xon_reg};
  assign cal_len_word      = {{(DATA_W - `RP_CAL_W - 1) {1'b0}}, cal_len_reg};
  assign apply_word        = {DATA_W{1'b0}};
  assign sizes_word        = {8'd0, CLASS_GROUPS[7:0], QUEUES_PER_PORT[7:0], NUM_PORTS[7:0]};

  always @(posedge clk) begin
    if (!rst_n) lossless_reg <= RESET_LOSSLESS;
    else if (write_ok & (addr == ADDR_LOSSLESS)) lossless_reg <= write_word[`RP_NUM_PRIO-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) shared_size_reg <= RESET_SHARED[CNT_W-1:0];
    else if (write_ok & (addr == ADDR_SHARED_SIZE)) shared_size_reg <= write_word[CNT_W-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) wd_enable_reg <= 1'b1;
    else if (write_ok & (addr == ADDR_WD_CTRL)) wd_enable_reg <= write_word[0];
  end

  always @(posedge clk) begin
    if (!rst_n) wd_detect_reg <= RESET_DETECT[`RP_WD_TIME_W-1:0];
    else if (write_ok & (addr == ADDR_WD_DETECT)) wd_detect_reg <= write_word[`RP_WD_TIME_W-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) wd_restore_reg <= RESET_RESTORE[`RP_WD_TIME_W-1:0];
    else if (write_ok & (addr == ADDR_WD_RESTORE)) wd_restore_reg <= write_word[`RP_WD_TIME_W-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) wd_timebase_reg <= RESET_TIMEBASE[`RP_WD_BASE_W-1:0];
    else if (write_ok & (addr == ADDR_WD_TIMEBASE))
      wd_timebase_reg <= write_word[`RP_WD_BASE_W-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) copy_reserve_reg <= RESET_COPY_RESERVE[COPY_CNT_W-1:0];
    else if (write_ok & (addr == ADDR_COPY_RESERVE)) copy_reserve_reg <= write_word[COPY_CNT_W-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) copy_xoff_reg <= RESET_COPY_XOFF[COPY_CNT_W-1:0];
    else if (write_ok & (addr == ADDR_COPY_XOFF)) copy_xoff_reg <= write_word[COPY_CNT_W-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) copy_xon_reg <= RESET_COPY_XON[COPY_CNT_W-1:0];
    else if (write_ok & (addr == ADDR_COPY_XON)) copy_xon_reg <= write_word[COPY_CNT_W-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) cal_len_reg <= RESET_CAL_LEN[`RP_CAL_W:0];
    else if (write_ok & (addr == ADDR_CAL_LEN)) cal_len_reg <= write_word[`RP_CAL_W:0];
  end

  // Calendar load strobe, high with the first cycle of new calendar values
  reg cal_load_reg;

  always @(posedge clk) begin
    if (!rst_n) cal_load_reg <= 1'b1;
    else cal_load_reg <= write_ok & (hit_cal_slot | (addr == ADDR_CAL_LEN));
  end

  assign cfg_cal_load = cal_load_reg;

  // APPLY bits are one-cycle pulses
  assign apply_write  = write_ok & (addr == ADDR_APPLY);

  always @(posedge clk) begin
    if (!rst_n) apply_reg <= {NUM_PORTS{1'b0}};
    else if (apply_write | (|apply_reg))
      apply_reg <= apply_write ? (write_data[NUM_PORTS-1:0] & strobe_mask[NUM_PORTS-1:0]) :
          {NUM_PORTS{1'b0}};
  end

  assign cfg_lossless_mask = lossless_reg;
  assign cfg_shared_size   = shared_size_reg;
  assign cfg_wd_enable     = wd_enable_reg;
  assign cfg_wd_detect     = wd_detect_reg;
  assign cfg_wd_restore    = wd_restore_reg;
  assign cfg_wd_timebase   = wd_timebase_reg;
  assign cfg_copy_reserve  = copy_reserve_reg;
  assign cfg_copy_xoff     = copy_xoff_reg;
  assign cfg_copy_xon      = copy_xon_reg;
  assign cfg_cal_len       = cal_len_reg;
  assign cfg_apply         = apply_reg;

  // ==========================================================================
  // Admission profiles
  // ==========================================================================
  wire [DATA_W-1:0] profile_word[0:`RP_NUM_PROFILES*4-1];

  genvar prof;
  genvar field;
  generate
    for (prof = 0; prof < `RP_NUM_PROFILES; prof = prof + 1) begin : g_profile
      for (field = 0; field < 4; field = field + 1) begin : g_field
        localparam RESET_VALUE = (prof == 0 && field == 0) ? RESET_MIN :
                                 (prof == 1 && field == 0) ? RESET_MIN :
                                 (prof == 1 && field == 1) ? RESET_HDRM :
                                 (prof == 1 && field == 2) ? RESET_XOFF :
                                 (prof == 1 && field == 3) ? RESET_XON : 0;

        reg  [CNT_W-1:0] value_reg;
        wire             value_en;

        assign value_en = write_ok & hit_profile & (profile_index == prof) &
            (profile_field == field);

        always @(posedge clk) begin
          if (!rst_n) value_reg <= RESET_VALUE[CNT_W-1:0];
          else if (value_en) value_reg <= write_word[CNT_W-1:0];
        end

        assign profile_word[prof*4+field] = {{(DATA_W - CNT_W) {1'b0}}, value_reg};
      end

      assign cfg_prof_min[prof*CNT_W+:CNT_W]  = g_field[0].value_reg;
      assign cfg_prof_hdrm[prof*CNT_W+:CNT_W] = g_field[1].value_reg;
      assign cfg_prof_xoff[prof*CNT_W+:CNT_W] = g_field[2].value_reg;
      assign cfg_prof_xon[prof*CNT_W+:CNT_W]  = g_field[3].value_reg;
    end
  endgenerate

  // ==========================================================================
  // Priority map
  // ==========================================================================
  wire [DATA_W-1:0] prio_map_word[0:QUEUES_PER_PORT-1];

  genvar qindex;
  generate
    for (qindex = 0; qindex < QUEUES_PER_PORT; qindex = qindex + 1) begin : g_prio_map
      localparam RESET_VALUE = prio_reset(qindex);

      reg  [`RP_PRIO_W-1:0] prio_reg;
      wire                  prio_en;

      assign prio_en = write_ok & hit_prio_map & (slot_index == qindex);

      always @(posedge clk) begin
        if (!rst_n) prio_reg <= RESET_VALUE[`RP_PRIO_W-1:0];
        else if (prio_en) prio_reg <= write_word[`RP_PRIO_W-1:0];
      end

      assign cfg_prio_map[qindex*`RP_PRIO_W+:`RP_PRIO_W] = prio_reg;
      assign prio_map_word[qindex] = {{(DATA_W - `RP_PRIO_W) {1'b0}}, prio_reg};
    end
  endgenerate

  // ==========================================================================
  // Port calendar
  // ==========================================================================
  wire [DATA_W-1:0] cal_slot_word[0:`RP_CAL_SLOTS-1];

  genvar slot;
  generate
    for (slot = 0; slot < `RP_CAL_SLOTS; slot = slot + 1) begin : g_cal_slot
      localparam RESET_VALUE = cal_reset_port(slot);

      reg  [PORT_W-1:0] port_reg;
      wire              port_en;

      assign port_en = write_ok & hit_cal_slot & (slot_index == slot);

      always @(posedge clk) begin
        if (!rst_n) port_reg <= RESET_VALUE[PORT_W-1:0];
        else if (port_en) port_reg <= write_word[PORT_W-1:0];
      end

      assign cfg_cal_port[slot*PORT_W+:PORT_W] = port_reg;
      assign cal_slot_word[slot] = {{(DATA_W - PORT_W) {1'b0}}, port_reg};
    end
  endgenerate

  // ==========================================================================
  // Ingress group profiles
  // ==========================================================================
  wire [DATA_W-1:0] pg_profile_word[0:PORT_SLOTS-1];

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_pg_profile
      reg  [PG_PROF_W-1:0] select_reg;
      wire                 select_en;

      assign select_en = write_ok & hit_pg_profile & (port_index == port);

      always @(posedge clk) begin
        if (!rst_n) select_reg <= RESET_PG_PROFILE;
        else if (select_en) select_reg <= write_word[PG_PROF_W-1:0];
      end

      assign cfg_pg_prof[port*PG_PROF_W+:PG_PROF_W] = select_reg;
      assign pg_profile_word[port] = {{(DATA_W - PG_PROF_W) {1'b0}}, select_reg};
    end
  endgenerate

  // Unused read slots return 0 so that every index has a defined value
  generate
    for (port = NUM_PORTS; port < PORT_SLOTS; port = port + 1) begin : g_pg_profile_pad
      assign pg_profile_word[port] = {DATA_W{1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Group quanta
  // ==========================================================================
  wire [DATA_W-1:0] g_quantum_word[0:GROUP_SLOTS-1];

  genvar group;
  generate
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin : g_group
      reg  [QUANTUM_W-1:0] quantum_reg;
      wire                 quantum_en;

      assign quantum_en = write_ok & hit_g_quantum & (group_index == group);

      always @(posedge clk) begin
        if (!rst_n) quantum_reg <= RESET_QUANTUM[QUANTUM_W-1:0];
        else if (quantum_en) quantum_reg <= write_word[QUANTUM_W-1:0];
      end

      assign cfg_g_quantum[group*QUANTUM_W+:QUANTUM_W] = quantum_reg;
      assign g_quantum_word[group] = {{(DATA_W - QUANTUM_W) {1'b0}}, quantum_reg};
    end
  endgenerate

  generate
    for (group = NUM_GROUPS; group < GROUP_SLOTS; group = group + 1) begin : g_group_pad
      assign g_quantum_word[group] = {DATA_W{1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Queue configuration
  // ==========================================================================
  wire [DATA_W-1:0] q_quantum_word[0:QUEUE_SLOTS-1];
  wire [DATA_W-1:0] q_alpha_word[0:QUEUE_SLOTS-1];
  wire [DATA_W-1:0] q_mark_word[0:QUEUE_SLOTS-1];

  genvar queue;
  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      wire                   selected;
      wire [  QUANTUM_W-1:0] quantum;
      wire [`RP_ALPHA_W-1:0] alpha;
      wire [      CNT_W-1:0] mark;

      assign selected = write_ok & (queue_index == queue);

      rp_csr_queue #(
          .MARK_W       (CNT_W),
          .RESET_QUANTUM(RESET_QUANTUM),
          .RESET_ALPHA  (RESET_ALPHA),
          .RESET_MARK   (RESET_MARK)
      ) u_queue (
          .clk          (clk),
          .rst_n        (rst_n),
          .write_word   (write_word),
          .write_quantum(selected & hit_q_quantum),
          .write_alpha  (selected & hit_q_alpha),
          .write_mark   (selected & hit_q_mark),
          .quantum      (quantum),
          .alpha        (alpha),
          .mark         (mark)
      );

      assign cfg_q_quantum[queue*QUANTUM_W+:QUANTUM_W] = quantum;
      assign cfg_q_alpha[queue*`RP_ALPHA_W+:`RP_ALPHA_W] = alpha;
      assign cfg_q_mark[queue*CNT_W+:CNT_W] = mark;

      assign q_quantum_word[queue] = {{(DATA_W - QUANTUM_W) {1'b0}}, quantum};
      assign q_alpha_word[queue] = {{(DATA_W - `RP_ALPHA_W) {1'b0}}, alpha};
      assign q_mark_word[queue] = {{(DATA_W - CNT_W) {1'b0}}, mark};
    end
  endgenerate

  generate
    for (queue = NUM_QUEUES; queue < QUEUE_SLOTS; queue = queue + 1) begin : g_queue_pad
      assign q_quantum_word[queue] = {DATA_W{1'b0}};
      assign q_alpha_word[queue]   = {DATA_W{1'b0}};
      assign q_mark_word[queue]    = {DATA_W{1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Read data
  // ==========================================================================
  // Array reads use the low index bits only, and the hit flags exclude
  // indexes past each array's end.
  wire [     PORT_W-1:0] port_select;
  wire [GROUP_SEL_W-1:0] group_select;
  wire [      QID_W-1:0] prio_select;

  assign port_select  = port_index[PORT_W-1:0];
  assign group_select = group_index[GROUP_SEL_W-1:0];
  assign prio_select  = slot_index[QID_W-1:0];

  always @(*) begin
    read_value = {DATA_W{1'b0}};
    case (addr)
      ADDR_ID:           read_value = ID_VALUE;
      ADDR_SIZES:        read_value = sizes_word;
      ADDR_LOSSLESS:     read_value = lossless_word;
      ADDR_SHARED_SIZE:  read_value = shared_size_word;
      ADDR_WD_CTRL:      read_value = wd_ctrl_word;
      ADDR_WD_DETECT:    read_value = wd_detect_word;
      ADDR_WD_RESTORE:   read_value = wd_restore_word;
      ADDR_WD_TIMEBASE:  read_value = wd_timebase_word;
      ADDR_COPY_RESERVE: read_value = copy_reserve_word;
      ADDR_COPY_XOFF:    read_value = copy_xoff_word;
      ADDR_COPY_XON:     read_value = copy_xon_word;
      ADDR_CAL_LEN:      read_value = cal_len_word;
      ADDR_APPLY:        read_value = apply_word;
      default: begin
        if (hit_profile) read_value = profile_word[{profile_index, profile_field}];
        if (hit_prio_map) read_value = prio_map_word[prio_select];
        if (hit_cal_slot) read_value = cal_slot_word[slot_index];
        if (hit_pg_profile) read_value = pg_profile_word[port_select];
        if (hit_g_quantum) read_value = g_quantum_word[group_select];
        if (hit_q_quantum) read_value = q_quantum_word[queue_select];
        if (hit_q_alpha) read_value = q_alpha_word[queue_select];
        if (hit_q_mark) read_value = q_mark_word[queue_select];
      end
    endcase
  end

endmodule
