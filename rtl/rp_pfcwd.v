// ============================================================================
// rp_pfcwd.v : pause-storm watchdog and queue drop mode
// ============================================================================
`include "rp_tm_defs.vh"

module rp_pfcwd #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    clk,
    rst_n,
    pause_rx,
    pick_valid,
    pick_queue,
    q_nonempty,
    q_flush_pending,
    q_paused,
    q_dropmode,
    xoff_block,
    cfg_lossless_mask,
    cfg_prio_map,
    cfg_wd_enable,
    cfg_wd_detect,
    cfg_wd_restore,
    cfg_wd_timebase,
    evt_q_storm,
    evt_q_restore
);

  // The shared width header defines more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire [NUM_PG-1:0] pause_rx;
  input wire pick_valid;
  input wire [GQ_W-1:0] pick_queue;
  input wire [NUM_QUEUES-1:0] q_nonempty;
  input wire [NUM_QUEUES-1:0] q_flush_pending;

  output wire [NUM_QUEUES-1:0] q_paused;
  output wire [NUM_QUEUES-1:0] q_dropmode;
  output wire [NUM_PG-1:0] xoff_block;

  input wire [`RP_NUM_PRIO-1:0] cfg_lossless_mask;
  input wire [QUEUES_PER_PORT*`RP_PRIO_W-1:0] cfg_prio_map;
  input wire cfg_wd_enable;
  input wire [`RP_WD_TIME_W-1:0] cfg_wd_detect;
  input wire [`RP_WD_TIME_W-1:0] cfg_wd_restore;
  input wire [`RP_WD_BASE_W-1:0] cfg_wd_timebase;

  output wire [NUM_QUEUES-1:0] evt_q_storm;
  output wire [NUM_QUEUES-1:0] evt_q_restore;

  localparam TIME_W = `RP_WD_TIME_W;
  localparam BASE_W = `RP_WD_BASE_W;
  localparam NUM_PRIO = `RP_NUM_PRIO;
  localparam PRIO_W = `RP_PRIO_W;
  localparam SLOW_GAP_W = 4;
  localparam [SLOW_GAP_W-1:0] SLOW_GAP_LAST = {SLOW_GAP_W{1'b1}};
  localparam QUEUE_SLOTS = 1 << GQ_W;
  localparam PORT_SLOTS = 1 << PORT_W;
  localparam LAST_PORT_INDEX = NUM_PORTS - 1;
  localparam [PORT_W-1:0] LAST_PORT = LAST_PORT_INDEX[PORT_W-1:0];
  localparam [QID_W-1:0] LAST_QUEUE = NC_QUEUE[QID_W-1:0];
  localparam [GQ_W-1:0] QUEUE_STRIDE = QUEUES_PER_PORT[GQ_W-1:0];

  // ==========================================================================
  // Time base
  // ==========================================================================
  // Time stands still while no stamp is held and no lossless priority is
  // paused. Only differences between stamps and the present time are used,
  // and fast scan starts the clock before the first stamp is taken.
  reg  [BASE_W-1:0] base_reg;
  reg  [TIME_W-1:0] time_reg;
  wire              timer_en;
  wire              tick;

  // A time base of 0 or 1 ticks every cycle
  assign tick = timer_en & (({1'b0, base_reg} + 1'b1) >= {1'b0, cfg_wd_timebase});

  always @(posedge clk) begin
    if (!rst_n) base_reg <= {BASE_W{1'b0}};
    else if (timer_en) base_reg <= tick ? {BASE_W{1'b0}} : base_reg + 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) time_reg <= {TIME_W{1'b0}};
    else if (tick) time_reg <= time_reg + 1'b1;
  end

  // ==========================================================================
  // Lossless priorities
  // ==========================================================================
  wire [NUM_PG-1:0] lossless_pg;
  wire [NUM_PG-1:0] lossless_pause;

  assign lossless_pg    = {NUM_PORTS{cfg_lossless_mask}};
  assign lossless_pause = pause_rx & lossless_pg;

  // ==========================================================================
  // Scan pointer
  // ==========================================================================
  reg     [    PORT_W-1:0] scan_port_reg;
  reg     [     QID_W-1:0] scan_queue_reg;
  reg     [SLOW_GAP_W-1:0] gap_reg;
  reg     [    NUM_PG-1:0] sticky_reg;
  wire                     fast_scan;
  wire                     gap_en;
  wire                     visit;
  wire                     scan_first;
  wire                     scan_last;
  wire    [      GQ_W-1:0] scan_global;
  wire    [      GQ_W-1:0] scan_port_wide;

  // One queue a cycle while a lossless priority is paused, else one per 16.
  // The live pause counts as well as the sticky bits, so the scan speeds up in
  // the cycle the pause starts and makes up for the cycle of the visit
  // pipeline. The live and sticky folds are kept apart so that pause_rx, a
  // late input, passes only one OR tree and the mask before the visit.
  reg     [  NUM_PRIO-1:0] live_prio;
  reg     [  NUM_PRIO-1:0] sticky_prio;
  wire                     live_fast;
  wire                     sticky_fast;

  integer                  fold;
  always @(*) begin
    live_prio   = {NUM_PRIO{1'b0}};
    sticky_prio = {NUM_PRIO{1'b0}};
    for (fold = 0; fold < NUM_PORTS; fold = fold + 1) begin
      live_prio   = live_prio | pause_rx[fold*NUM_PRIO+:NUM_PRIO];
      sticky_prio = sticky_prio | sticky_reg[fold*NUM_PRIO+:NUM_PRIO];
    end
  end

  assign live_fast      = |(live_prio & cfg_lossless_mask);
  assign sticky_fast    = |(sticky_prio & cfg_lossless_mask);
  assign fast_scan      = live_fast | sticky_fast;
  assign visit          = fast_scan | (gap_reg == SLOW_GAP_LAST);
  assign gap_en         = ~fast_scan | (gap_reg != {SLOW_GAP_W{1'b0}});
  assign scan_first     = (scan_queue_reg == {QID_W{1'b0}});
  assign scan_last      = (scan_queue_reg == LAST_QUEUE);
  assign scan_port_wide = {{(GQ_W - PORT_W) {1'b0}}, scan_port_reg};
  assign scan_global    = scan_port_wide * QUEUE_STRIDE + {{(GQ_W - QID_W) {1'b0}}, scan_queue_reg};

  always @(posedge clk) begin
    if (!rst_n) gap_reg <= {SLOW_GAP_W{1'b0}};
    else if (gap_en) gap_reg <= visit ? {SLOW_GAP_W{1'b0}} : gap_reg + 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) scan_queue_reg <= {QID_W{1'b0}};
    else if (visit) scan_queue_reg <= scan_last ? {QID_W{1'b0}} : scan_queue_reg + 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) scan_port_reg <= {PORT_W{1'b0}};
    else if (visit & scan_last)
      scan_port_reg <= (scan_port_reg == LAST_PORT) ? {PORT_W{1'b0}} : scan_port_reg + 1'b1;
  end

  // ==========================================================================
  // Sticky pause
  // ==========================================================================
  // A lossless pause sets its sticky bit. The visit of the port's first queue
  // arms the bits set so far, and the visit of its last queue clears the armed
  // bits that no new pause has set since, so every queue of the port sees
  // every pause at least once.
  reg  [           NUM_PRIO-1:0] armed_reg;
  reg  [           NUM_PRIO-1:0] fresh_reg;
  wire [           NUM_PRIO-1:0] sticky_port;
  wire [           NUM_PRIO-1:0] pause_port;
  wire [           NUM_PRIO-1:0] consume_port;
  wire [             NUM_PG-1:0] consume;

  // Vectors read by the scan pointer are padded to a power of two so that
  // every pointer value selects a defined bit.
  reg  [PORT_SLOTS*NUM_PRIO-1:0] sticky_padded;
  reg  [PORT_SLOTS*NUM_PRIO-1:0] pause_padded;

  always @(*) begin
    sticky_padded             = {(PORT_SLOTS * NUM_PRIO) {1'b0}};
    sticky_padded[NUM_PG-1:0] = sticky_reg;
    pause_padded              = {(PORT_SLOTS * NUM_PRIO) {1'b0}};
    pause_padded[NUM_PG-1:0]  = lossless_pause;
  end

  assign sticky_port  = sticky_padded[scan_port_reg*NUM_PRIO+:NUM_PRIO];
  assign pause_port   = pause_padded[scan_port_reg*NUM_PRIO+:NUM_PRIO];
  assign consume_port = scan_first ? sticky_port : (armed_reg & ~fresh_reg);

  wire first_visit;

  assign first_visit = visit & scan_first;

  always @(posedge clk) begin
    if (!rst_n) armed_reg <= {NUM_PRIO{1'b0}};
    else if (first_visit) armed_reg <= sticky_port;
  end

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < NUM_PRIO; bit_index = bit_index + 1) begin : g_fresh
      always @(posedge clk) begin
        if (!rst_n) fresh_reg[bit_index] <= 1'b0;
        else if (first_visit | pause_port[bit_index])
          fresh_reg[bit_index] <= pause_port[bit_index] | (fresh_reg[bit_index] & ~first_visit);
      end
    end
  endgenerate

  // Each bit is set by its own pause and cleared by its own consume, with no
  // enable shared across the vector. The consume mask is decoded from the
  // pointer and the sticky state alone, so the visit, which carries the live
  // pause, meets it in a single AND.
  wire [NUM_PG-1:0] consume_ready;

  genvar port_index;
  generate
    for (port_index = 0; port_index < NUM_PORTS; port_index = port_index + 1) begin : g_consume
      wire port_last;

      assign port_last = scan_last & (scan_port_reg == port_index);
      assign consume_ready[port_index*NUM_PRIO+:NUM_PRIO] =
          port_last ? consume_port : {NUM_PRIO{1'b0}};
    end
  endgenerate

  assign consume = consume_ready & {NUM_PG{visit}};

  generate
    for (bit_index = 0; bit_index < NUM_PG; bit_index = bit_index + 1) begin : g_sticky
      always @(posedge clk) begin
        if (!rst_n) sticky_reg[bit_index] <= 1'b0;
        else if (lossless_pause[bit_index] | consume[bit_index])
          sticky_reg[bit_index] <= lossless_pause[bit_index];
      end
    end
  endgenerate

  // ==========================================================================
  // Visit read
  // ==========================================================================
  reg  [ NUM_QUEUES-1:0] dropmode_reg;
  wire [ NUM_QUEUES-1:0] stamp_valid;
  wire [     TIME_W-1:0] stamp_value     [0:QUEUE_SLOTS-1];
  reg  [QUEUE_SLOTS-1:0] backlog_padded;
  reg  [QUEUE_SLOTS-1:0] flushing_padded;
  reg  [QUEUE_SLOTS-1:0] dropmode_padded;
  reg  [QUEUE_SLOTS-1:0] stamped_padded;
  wire [     PRIO_W-1:0] scan_prio;
  wire                   scan_paused;
  wire                   scan_lossless;
  wire                   scan_backlog;
  wire                   scan_dropmode;
  wire                   scan_picked;
  wire                   scan_watch;
  wire                   scan_quiet;

  assign scan_prio = cfg_prio_map[scan_queue_reg*PRIO_W+:PRIO_W];
  assign scan_paused = sticky_port[scan_prio] | pause_port[scan_prio];
  assign scan_lossless = cfg_lossless_mask[scan_prio];

  always @(*) begin
    backlog_padded                  = {QUEUE_SLOTS{1'b0}};
    backlog_padded[NUM_QUEUES-1:0]  = q_nonempty;
    flushing_padded                 = {QUEUE_SLOTS{1'b0}};
    flushing_padded[NUM_QUEUES-1:0] = q_flush_pending;
    dropmode_padded                 = {QUEUE_SLOTS{1'b0}};
    dropmode_padded[NUM_QUEUES-1:0] = dropmode_reg;
    stamped_padded                  = {QUEUE_SLOTS{1'b0}};
    stamped_padded[NUM_QUEUES-1:0]  = stamp_valid;
  end

  assign scan_backlog = backlog_padded[scan_global];
  assign scan_dropmode = dropmode_padded[scan_global];
  assign scan_picked = pick_valid & (pick_queue == scan_global);

  // Outside drop mode the stamp marks the start of the pause, in drop mode
  // the start of the pause-free time.
  assign scan_watch = cfg_wd_enable & ~scan_dropmode & scan_lossless & scan_backlog & scan_paused &
      ~scan_picked;
  assign scan_quiet = scan_dropmode & ~scan_paused;

  // visit registers, decided on in the next cycle
  reg              visit_valid_reg;
  reg [  GQ_W-1:0] visit_queue_reg;
  reg              visit_watch_reg;
  reg              visit_quiet_reg;
  reg              visit_flushing_reg;
  reg              visit_stamped_reg;
  reg [TIME_W-1:0] visit_stamp_reg;

  always @(posedge clk) begin
    if (!rst_n) visit_valid_reg <= 1'b0;
    else if (visit | visit_valid_reg) visit_valid_reg <= visit;
  end

  always @(posedge clk) begin
    if (visit) begin
      visit_queue_reg    <= scan_global;
      visit_watch_reg    <= scan_watch;
      visit_quiet_reg    <= scan_quiet;
      visit_flushing_reg <= flushing_padded[scan_global];
      visit_stamped_reg  <= stamped_padded[scan_global];
      visit_stamp_reg    <= stamp_value[scan_global];
    end
  end

  // ==========================================================================
  // Visit decision
  // ==========================================================================
  wire              visit_picked;
  wire [TIME_W-1:0] visit_age;
  wire              watch;
  wire              storm;
  wire              restore;
  wire              restore_due;
  wire              restore_hold;
  wire              stamp_load;
  wire              stamp_keep;
  wire [TIME_W-1:0] stamp_data;

  // A pick or a disable in the cycle between read and write still drops the
  // stamp, as it would at once outside the pipeline.
  assign visit_picked = pick_valid & (pick_queue == visit_queue_reg);
  assign watch = visit_watch_reg & cfg_wd_enable & ~visit_picked;
  assign visit_age = time_reg - visit_stamp_reg;
  assign storm = visit_valid_reg & watch & visit_stamped_reg & (visit_age >= cfg_wd_detect);
  assign restore_due = visit_valid_reg & visit_quiet_reg & visit_stamped_reg &
      (visit_age >= cfg_wd_restore);
  assign restore = restore_due & ~visit_flushing_reg;
  assign stamp_keep = visit_stamped_reg & ~storm & ~restore & (watch | visit_quiet_reg);

  // A restore held back by its flush moves the stamp up to exactly the
  // restore time ago. The age then never passes the restore time by more
  // than one scan, so it cannot wrap however long the flush waits.
  assign restore_hold = restore_due & visit_flushing_reg;
  assign stamp_load = (~visit_stamped_reg & (watch | visit_quiet_reg)) | restore_hold;

  // Only a held restore loads over a valid stamp, so the stamp flag selects
  // the data and the age compare drives the enables alone.
  assign stamp_data = visit_stamped_reg ? time_reg - cfg_wd_restore : time_reg;

  // ==========================================================================
  // Per-queue state
  // ==========================================================================
  wire [NUM_QUEUES-1:0] dropmode_next;
  wire [NUM_QUEUES-1:0] paused_next;
  wire [    NUM_PG-1:0] paused_pg;

  // The scheduler follows the live pause. The sticky bits only serve the scan,
  // so a queue resumes as soon as its MAC releases the pause.
  assign paused_pg = pause_rx;

  genvar queue;
  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_queue
      localparam PORT = queue / QUEUES_PER_PORT;
      localparam INDEX = queue % QUEUES_PER_PORT;

      reg  [  TIME_W-1:0] stamp_reg;
      reg                 valid_reg;
      wire                write_here;
      wire                pick_here;
      wire                disabled_here;
      wire                valid_next;
      wire                valid_en;
      wire [  PRIO_W-1:0] prio;
      wire [NUM_PRIO-1:0] port_paused;

      assign write_here = visit_valid_reg & (visit_queue_reg == queue);
      assign pick_here = pick_valid & (pick_queue == queue) & ~dropmode_reg[queue];
      assign disabled_here = ~cfg_wd_enable & ~dropmode_reg[queue] & valid_reg;
      assign valid_next = write_here & (stamp_load | stamp_keep);
      assign valid_en = write_here | pick_here | disabled_here;
      assign prio = cfg_prio_map[INDEX*PRIO_W+:PRIO_W];

      always @(posedge clk) begin
        if (!rst_n) valid_reg <= 1'b0;
        else if (valid_en) valid_reg <= valid_next;
      end

      always @(posedge clk) begin
        if (!rst_n) stamp_reg <= {TIME_W{1'b0}};
        else if (write_here & stamp_load) stamp_reg <= stamp_data;
      end

      assign dropmode_next[queue] = (write_here & storm) |
          (dropmode_reg[queue] & ~(write_here & restore));
      assign port_paused = paused_pg[PORT*NUM_PRIO+:NUM_PRIO];
      assign paused_next[queue] = port_paused[prio] & ~dropmode_next[queue];
      assign stamp_value[queue] = stamp_reg;
      assign stamp_valid[queue] = valid_reg;
    end
  endgenerate

  generate
    for (queue = NUM_QUEUES; queue < QUEUE_SLOTS; queue = queue + 1) begin : g_queue_pad
      assign stamp_value[queue] = {TIME_W{1'b0}};
    end
  endgenerate

  assign timer_en = fast_scan | (|stamp_valid) | (|dropmode_reg);

  always @(posedge clk) begin
    if (!rst_n) dropmode_reg <= {NUM_QUEUES{1'b0}};
    else if (visit_valid_reg) dropmode_reg <= dropmode_next;
  end

  reg [NUM_QUEUES-1:0] paused_reg;

  // Per-queue enables, because a pause_rx OR over every queue would make a
  // late global enable.
  generate
    for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin : g_paused
      always @(posedge clk) begin
        if (!rst_n) paused_reg[queue] <= 1'b0;
        else if (paused_next[queue] | paused_reg[queue]) paused_reg[queue] <= paused_next[queue];
      end
    end
  endgenerate

  // ==========================================================================
  // Events
  // ==========================================================================
  // The event vectors are decoded ahead of their flops, so the counters of
  // the register block take them straight from a register.
  reg                   storm_reg;
  reg                   restore_reg;
  reg  [NUM_QUEUES-1:0] storm_event_reg;
  reg  [NUM_QUEUES-1:0] restore_event_reg;
  wire                  event_en;
  wire [NUM_QUEUES-1:0] visit_dec = {{(NUM_QUEUES - 1) {1'b0}}, 1'b1} << visit_queue_reg;

  assign event_en = storm_reg | restore_reg | storm | restore;

  always @(posedge clk) begin
    if (!rst_n) begin
      storm_reg         <= 1'b0;
      restore_reg       <= 1'b0;
      storm_event_reg   <= {NUM_QUEUES{1'b0}};
      restore_event_reg <= {NUM_QUEUES{1'b0}};
    end else if (event_en) begin
      storm_reg         <= storm;
      restore_reg       <= restore;
      storm_event_reg   <= visit_dec & {NUM_QUEUES{storm}};
      restore_event_reg <= visit_dec & {NUM_QUEUES{restore}};
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // The XOFF block is decoded from the drop-mode flops and the priority map
  // without a register, so it can never lag drop mode or a map change.
  genvar port;
  genvar prio;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_block_port
      for (prio = 0; prio < NUM_PRIO; prio = prio + 1) begin : g_block_prio
        wire [QUEUES_PER_PORT-1:0] match;
        genvar index;
        for (index = 0; index < QUEUES_PER_PORT; index = index + 1) begin : g_match
          assign match[index] = dropmode_reg[port*QUEUES_PER_PORT+index] &
              (cfg_prio_map[index*PRIO_W+:PRIO_W] == prio);
        end
        assign xoff_block[port*NUM_PRIO+prio] = |match;
      end
    end
  endgenerate

  assign q_dropmode = dropmode_reg;
  assign q_paused = paused_reg;
  assign evt_q_storm = storm_event_reg;
  assign evt_q_restore = restore_event_reg;

endmodule
