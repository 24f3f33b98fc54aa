// ============================================================================
// rp_sched_cal.v : port calendar, claims and first pipeline stage
// ============================================================================
`include "rp_tm_defs.vh"

module rp_sched_cal #(
    parameter NUM_PORTS = 18,
    parameter PORT_W    = 5
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire [           NUM_PORTS-1:0] port_elig,
    input  wire [`RP_CAL_SLOTS*PORT_W-1:0] cfg_cal_port,
    input  wire [             `RP_CAL_W:0] cfg_cal_len,
    input  wire                            cfg_cal_load,
    output wire                            eval,
    output wire [           NUM_PORTS-1:0] grant,
    output wire                            sel_valid,
    output wire [              PORT_W-1:0] sel_port
);

  localparam SLOTS = `RP_CAL_SLOTS;
  localparam SLOT_W = `RP_CAL_W;
  localparam GROUP = 8;
  localparam GROUPS = SLOTS / GROUP;
  localparam CLAIM_W = 2;
  localparam [CLAIM_W-1:0] CLAIM_MAX = {CLAIM_W{1'b1}};

  // ==========================================================================
  // Calendar copy
  // ==========================================================================
  // The slot masks and slot ports are loaded together on the register
  // block's load strobe, so the search starts from a clock edge and both
  // copies always agree.
  reg     [NUM_PORTS*SLOTS-1:0] own_next;
  reg     [NUM_PORTS*SLOTS-1:0] own_reg;
  reg     [   SLOTS*PORT_W-1:0] slot_port_reg;
  integer                       i;
  integer                       o;

  always @* begin
    for (o = 0; o < NUM_PORTS; o = o + 1) begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        own_next[o*SLOTS+i] = (cfg_cal_port[i*PORT_W+:PORT_W] == o[PORT_W-1:0]) &
                              (i[SLOT_W:0] < cfg_cal_len);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      own_reg       <= {(NUM_PORTS * SLOTS) {1'b0}};
      slot_port_reg <= {(SLOTS * PORT_W) {1'b0}};
    end else if (cfg_cal_load) begin
      own_reg       <= own_next;
      slot_port_reg <= cfg_cal_port;
    end
  end

  // ==========================================================================
  // Pick window
  // ==========================================================================
  // A port is kept out of the search for the 3 cycles after its evaluation,
  // whether or not its step picks, while its step and pick are in flight.
  reg     [NUM_PORTS-1:0] window1_reg;
  reg     [NUM_PORTS-1:0] window2_reg;
  reg     [NUM_PORTS-1:0] window3_reg;

  wire    [NUM_PORTS-1:0] port_busy = window1_reg | window2_reg | window3_reg;
  wire    [NUM_PORTS-1:0] port_cand = port_elig & ~port_busy;

  // ==========================================================================
  // Candidate slots
  // ==========================================================================
  reg     [    SLOTS-1:0] slot_cand;
  integer                 c;

  always @* begin
    slot_cand = {SLOTS{1'b0}};
    for (c = 0; c < NUM_PORTS; c = c + 1) begin
      slot_cand = slot_cand | (own_reg[c*SLOTS+:SLOTS] & {SLOTS{port_cand[c]}});
    end
  end

  // ==========================================================================
  // Search after the pointer
  // ==========================================================================
  // The pointer is held as the mask of slots after the last one taken, so the
  // next mask is the prefix OR of the search, with no encoder in the loop.
  // The prefix is built per group of 8 slots and then across groups.
  reg  [SLOTS-1:0] after_reg;

  wire [SLOTS-1:0] upper = slot_cand & after_reg;
  wire [SLOTS-1:0] upper_below;
  wire [SLOTS-1:0] cand_below;

  rp_sched_cal_prefix #(
      .GROUP (GROUP),
      .GROUPS(GROUPS)
  ) u_upper_prefix (
      .bits (upper),
      .below(upper_below)
  );

  rp_sched_cal_prefix #(
      .GROUP (GROUP),
      .GROUPS(GROUPS)
  ) u_cand_prefix (
      .bits (slot_cand),
      .below(cand_below)
  );

  wire                    cal_found = |slot_cand;
  wire                    wrap = ~|upper;
  wire    [    SLOTS-1:0] slot_grant = wrap ? (slot_cand & ~cand_below) : (upper & ~upper_below);
  wire    [    SLOTS-1:0] after_next = wrap ? cand_below : upper_below;

  // Port of the slot taken, one-hot and encoded
  reg     [NUM_PORTS-1:0] cal_onehot;
  reg     [   PORT_W-1:0] cal_port;
  integer                 k;
  integer                 s;

  always @* begin
    for (k = 0; k < NUM_PORTS; k = k + 1) cal_onehot[k] = |(slot_grant & own_reg[k*SLOTS+:SLOTS]);
    cal_port = {PORT_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      cal_port = cal_port | (slot_port_reg[s*PORT_W+:PORT_W] & {PORT_W{slot_grant[s]}});
    end
  end

  // ==========================================================================
  // Claims
  // ==========================================================================
  // A slot passed while its port is in its window becomes a claim. A port
  // with a claim goes ahead of the calendar once its window ends, lowest port
  // first, and the pointer then stays put.
  wire [NUM_PORTS*CLAIM_W-1:0] claim;
  wire [        NUM_PORTS-1:0] claim_held;

  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_held
      assign claim_held[p] = |claim[p*CLAIM_W+:CLAIM_W];
    end
  endgenerate

  wire    [NUM_PORTS-1:0] claim_cand = port_cand & claim_held;
  wire                    claim_any = |claim_cand;
  reg     [NUM_PORTS-1:0] claim_below;
  reg     [   PORT_W-1:0] claim_port;
  integer                 j;

  always @* begin
    claim_below = claim_cand << 1;
    for (j = 1; j < NUM_PORTS; j = j * 2) claim_below = claim_below | (claim_below << j);
  end

  wire [NUM_PORTS-1:0] claim_take = claim_cand & ~claim_below;

  always @* begin
    claim_port = {PORT_W{1'b0}};
    for (j = 0; j < NUM_PORTS; j = j + 1) begin
      claim_port = claim_port | (j[PORT_W-1:0] & {PORT_W{claim_take[j]}});
    end
  end

  wire cal_take = cal_found & ~claim_any;

  assign eval = claim_any | cal_found;

  // Slots passed on the way to the one taken, wrapping past the end
  wire [    SLOTS-1:0] before_grant = ~(after_next | slot_grant);
  wire [    SLOTS-1:0] passed = wrap ? (after_reg | before_grant) : (after_reg & before_grant);

  reg                  pass_valid_reg;
  reg  [    SLOTS-1:0] passed_reg;
  reg  [NUM_PORTS-1:0] blocked_reg;

  wire [NUM_PORTS-1:0] blocked = port_elig & port_busy;
  wire                 pass_take = cal_take & (|blocked);
  wire                 pass_valid_en = pass_take | pass_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) pass_valid_reg <= 1'b0;
    else if (pass_valid_en) pass_valid_reg <= pass_take;
  end

  always @(posedge clk) begin
    if (pass_take) begin
      passed_reg  <= passed;
      blocked_reg <= blocked;
    end
  end

  // Claims are counted a cycle after the pass, while the port is still in
  // its window.
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_claim
      wire    [        SLOTS-1:0] hits = passed_reg & own_reg[p*SLOTS+:SLOTS];

      // Saturating count of the passed slots, in a tree
      reg     [CLAIM_W*SLOTS-1:0] tally;
      integer                     n;
      integer                     width;

      always @* begin
        for (n = 0; n < SLOTS; n = n + 1) begin
          tally[CLAIM_W*n+:CLAIM_W] = {{(CLAIM_W - 1) {1'b0}}, hits[n]};
        end
        for (width = SLOTS >> 1; width >= 1; width = width >> 1) begin
          for (n = 0; n < width; n = n + 1) begin
            tally[CLAIM_W*n+:CLAIM_W] = saturate({1'b0, tally[2*CLAIM_W*n+:CLAIM_W]} +
                                                 {1'b0, tally[2*CLAIM_W*n+CLAIM_W+:CLAIM_W]});
          end
        end
      end

      reg [CLAIM_W-1:0] claim_reg;

      wire adding = pass_valid_reg & blocked_reg[p];
      wire [CLAIM_W-1:0] added = adding ? tally[CLAIM_W-1:0] : {CLAIM_W{1'b0}};
      wire [CLAIM_W:0] total = {1'b0, claim_reg} + {1'b0, added} - {{CLAIM_W{1'b0}}, claim_take[p]};
      wire lapse = ~port_elig[p] & ~port_busy[p];
      wire [CLAIM_W-1:0] claim_next = lapse ? {CLAIM_W{1'b0}} : saturate(total);
      wire claim_en = claim_next != claim_reg;

      always @(posedge clk) begin
        if (!rst_n) claim_reg <= {CLAIM_W{1'b0}};
        else if (claim_en) claim_reg <= claim_next;
      end

      assign claim[p*CLAIM_W+:CLAIM_W] = claim_reg;
    end
  endgenerate

  function automatic [CLAIM_W-1:0] saturate;
    input [CLAIM_W:0] value;
    begin
      saturate = value[CLAIM_W] ? CLAIM_MAX : value[CLAIM_W-1:0];
    end
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================
  // The pointer resets past the last slot, so the first search wraps to 0.
  always @(posedge clk) begin
    if (!rst_n) after_reg <= {SLOTS{1'b0}};
    else if (cal_take) after_reg <= after_next;
  end

  wire [NUM_PORTS-1:0] port_grant = claim_any ? claim_take : cal_onehot;
  wire                 window_en = eval | (|port_busy);

  always @(posedge clk) begin
    if (!rst_n) begin
      window1_reg <= {NUM_PORTS{1'b0}};
      window2_reg <= {NUM_PORTS{1'b0}};
      window3_reg <= {NUM_PORTS{1'b0}};
    end else if (window_en) begin
      window1_reg <= port_grant;
      window2_reg <= window1_reg;
      window3_reg <= window2_reg;
    end
  end

  reg               sel_valid_reg;
  reg  [PORT_W-1:0] sel_port_reg;

  wire              sel_valid_en = eval | sel_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) sel_valid_reg <= 1'b0;
    else if (sel_valid_en) sel_valid_reg <= eval;
  end

  always @(posedge clk) begin
    if (eval) sel_port_reg <= claim_any ? claim_port : cal_port;
  end

  assign grant     = port_grant;
  assign sel_valid = sel_valid_reg;
  assign sel_port  = sel_port_reg;

endmodule
