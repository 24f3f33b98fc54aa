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
    input  wire [           NUM_PORTS-1:0] elig_next,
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
  // A port within its limit of one evaluation every 4 cycles owns at most a
  // quarter of the slots, and one search can pass all of them while the port
  // is in its window.
  localparam CLAIM_LIMIT = SLOTS / 4;
  localparam CLAIM_W = $clog2(CLAIM_LIMIT + 1);
  localparam [CLAIM_W-1:0] CLAIM_MAX = CLAIM_LIMIT[CLAIM_W-1:0];

  // ==========================================================================
  // Calendar copies
  // ==========================================================================
  // The slot masks load on the register block's strobe and feed the candidate
  // stage. The search reads slot ports and slot presence loaded one cycle
  // later, so that it always works on the calendar its candidates came from.
  reg     [NUM_PORTS*SLOTS-1:0] own_next;
  reg     [NUM_PORTS*SLOTS-1:0] own_reg;
  reg                           load_late_reg;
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
    if (!rst_n) own_reg <= {(NUM_PORTS * SLOTS) {1'b0}};
    else if (cfg_cal_load) own_reg <= own_next;
  end

  wire load_late_en = cfg_cal_load | load_late_reg;

  always @(posedge clk) begin
    if (!rst_n) load_late_reg <= 1'b0;
    else if (load_late_en) load_late_reg <= cfg_cal_load;
  end

  // Slot ports and port presence of the loaded masks
  reg [SLOTS*PORT_W-1:0] own_port;
  reg [   NUM_PORTS-1:0] own_any;

  always @* begin
    own_port = {(SLOTS * PORT_W) {1'b0}};
    for (o = 0; o < NUM_PORTS; o = o + 1) begin
      own_any[o] = |own_reg[o*SLOTS+:SLOTS];
      for (i = 0; i < SLOTS; i = i + 1) begin
        own_port[i*PORT_W+:PORT_W] = own_port[i*PORT_W+:PORT_W] |
                                     (o[PORT_W-1:0] & {PORT_W{own_reg[o*SLOTS+i]}});
      end
    end
  end

  reg [SLOTS*PORT_W-1:0] slot_port_reg;
  reg [   NUM_PORTS-1:0] has_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_port_reg <= {(SLOTS * PORT_W) {1'b0}};
      has_slot_reg  <= {NUM_PORTS{1'b0}};
    end else if (load_late_reg) begin
      slot_port_reg <= own_port;
      has_slot_reg  <= own_any;
    end
  end

  // ==========================================================================
  // Pick window
  // ==========================================================================
  // A port is kept out of the search for the 3 cycles after its evaluation,
  // whether or not its step picks, while its step and pick are in flight.
  reg  [NUM_PORTS-1:0] window1_reg;
  reg  [NUM_PORTS-1:0] window2_reg;
  reg  [NUM_PORTS-1:0] window3_reg;

  wire [NUM_PORTS-1:0] port_busy = window1_reg | window2_reg | window3_reg;

  // ==========================================================================
  // Candidate stage
  // ==========================================================================
  // Candidates are registered a cycle ahead of the search, leaving out the
  // ports that will still be in their window then. Only the port evaluated in
  // this cycle is unknown here, and the search removes it itself.
  reg  [NUM_PORTS-1:0] elig_reg;
  reg  [NUM_PORTS-1:0] pre_cand_reg;
  reg  [    SLOTS-1:0] slot_pre_reg;

  wire [NUM_PORTS-1:0] pre_cand_next = elig_next & ~window1_reg & ~window2_reg;
  wire                 elig_en = elig_next != elig_reg;
  wire                 pre_cand_en = pre_cand_next != pre_cand_reg;

  // The slot candidates change only with the port candidates or the masks.
  wire                 slot_pre_en = pre_cand_en | load_late_reg;
  wire [    SLOTS-1:0] slot_pre_next = owned_slots(own_reg, pre_cand_next);

  always @(posedge clk) begin
    if (!rst_n) elig_reg <= {NUM_PORTS{1'b0}};
    else if (elig_en) elig_reg <= elig_next;
  end

  always @(posedge clk) begin
    if (!rst_n) pre_cand_reg <= {NUM_PORTS{1'b0}};
    else if (pre_cand_en) pre_cand_reg <= pre_cand_next;
  end

  always @(posedge clk) begin
    if (!rst_n) slot_pre_reg <= {SLOTS{1'b0}};
    else if (slot_pre_en) slot_pre_reg <= slot_pre_next;
  end

  wire [NUM_PORTS-1:0] port_cand = pre_cand_reg & ~window1_reg;

  // ==========================================================================
  // Search after the pointer
  // ==========================================================================
  // The pointer is held as the mask of slots after the last one taken. Each
  // group of 8 slots finds its own first slot and port, and the groups are
  // then searched as 8 bits.
  reg                  sel_valid_reg;
  reg  [   PORT_W-1:0] sel_port_reg;
  reg  [    SLOTS-1:0] after_reg;

  // Slots of the port evaluated in the previous cycle are registered as a
  // mask, so the search starts from flops alone. own_reg always holds the
  // calendar of the next cycle's search.
  reg  [    SLOTS-1:0] slot_recent_reg;
  wire [NUM_PORTS-1:0] port_grant;
  wire [   PORT_W-1:0] port_next;
  wire [    SLOTS-1:0] slot_recent_next = owned_slots(own_reg, port_grant);

  wire                 slot_recent_en = eval | sel_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) slot_recent_reg <= {SLOTS{1'b0}};
    else if (slot_recent_en) slot_recent_reg <= slot_recent_next;
  end

  wire [   SLOTS-1:0] slot_cand = slot_pre_reg & ~slot_recent_reg;

  // Search within each group, from slot 0 and from the pointer
  wire [  GROUPS-1:0] cand_any;
  wire [  GROUPS-1:0] upper_any;
  wire [   SLOTS-1:0] cand_first;
  wire [   SLOTS-1:0] upper_first;
  wire [   SLOTS-1:0] cand_after;
  wire [   SLOTS-1:0] upper_after;
  wire [GROUPS*PORT_W-1:0] cand_port;
  wire [GROUPS*PORT_W-1:0] upper_port;
  wire [GROUPS*NUM_PORTS-1:0] cand_hot_port;
  wire [GROUPS*NUM_PORTS-1:0] upper_hot_port;

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire    [       GROUP-1:0] cand = slot_cand[g*GROUP+:GROUP];
      wire    [       GROUP-1:0] upper = cand & after_reg[g*GROUP+:GROUP];
      wire    [       GROUP-1:0] cand_below = group_below(cand);
      wire    [       GROUP-1:0] upper_below = group_below(upper);
      wire    [       GROUP-1:0] cand_hot = cand & ~cand_below;
      wire    [       GROUP-1:0] upper_hot = upper & ~upper_below;
      wire    [GROUP*PORT_W-1:0] ports = slot_port_reg[g*GROUP*PORT_W+:GROUP*PORT_W];
      reg     [      PORT_W-1:0] cand_enc;
      reg     [      PORT_W-1:0] upper_enc;
      reg     [   NUM_PORTS-1:0] cand_dec;
      reg     [   NUM_PORTS-1:0] upper_dec;
      integer                    n;

      always @* begin
        cand_enc  = {PORT_W{1'b0}};
        upper_enc = {PORT_W{1'b0}};
        for (n = 0; n < GROUP; n = n + 1) begin
          cand_enc  = cand_enc | (ports[n*PORT_W+:PORT_W] & {PORT_W{cand_hot[n]}});
          upper_enc = upper_enc | (ports[n*PORT_W+:PORT_W] & {PORT_W{upper_hot[n]}});
        end
        for (n = 0; n < NUM_PORTS; n = n + 1) begin
          cand_dec[n]  = cand_enc == n[PORT_W-1:0];
          upper_dec[n] = upper_enc == n[PORT_W-1:0];
        end
      end

      assign cand_any[g]                            = |cand;
      assign upper_any[g]                           = |upper;
      assign cand_first[g*GROUP+:GROUP]             = cand_hot;
      assign upper_first[g*GROUP+:GROUP]            = upper_hot;
      assign cand_after[g*GROUP+:GROUP]             = cand_below;
      assign upper_after[g*GROUP+:GROUP]            = upper_below;
      assign cand_port[g*PORT_W+:PORT_W]            = cand_enc;
      assign upper_port[g*PORT_W+:PORT_W]           = upper_enc;
      assign cand_hot_port[g*NUM_PORTS+:NUM_PORTS]  = cand_dec;
      assign upper_hot_port[g*NUM_PORTS+:NUM_PORTS] = upper_dec;
    end
  endgenerate

  // Across the groups, both searches run and the wrap picks one at the end.
  wire                    wrap = ~|upper_any;
  wire    [   GROUPS-1:0] cand_skip = group_below(cand_any);
  wire    [   GROUPS-1:0] upper_skip = group_below(upper_any);
  wire    [   GROUPS-1:0] cand_take = cand_any & ~cand_skip;
  wire    [   GROUPS-1:0] upper_take = upper_any & ~upper_skip;

  reg     [    SLOTS-1:0] cand_grant;
  reg     [    SLOTS-1:0] upper_grant;
  reg     [    SLOTS-1:0] cand_after_next;
  reg     [    SLOTS-1:0] upper_after_next;
  reg     [   PORT_W-1:0] cand_cal_port;
  reg     [   PORT_W-1:0] upper_cal_port;
  reg     [NUM_PORTS-1:0] cand_onehot;
  reg     [NUM_PORTS-1:0] upper_onehot;
  integer                 k;

  always @* begin
    cand_cal_port  = {PORT_W{1'b0}};
    upper_cal_port = {PORT_W{1'b0}};
    cand_onehot    = {NUM_PORTS{1'b0}};
    upper_onehot   = {NUM_PORTS{1'b0}};
    for (k = 0; k < GROUPS; k = k + 1) begin
      cand_grant[k*GROUP+:GROUP] = {GROUP{cand_take[k]}} & cand_first[k*GROUP+:GROUP];
      upper_grant[k*GROUP+:GROUP] = {GROUP{upper_take[k]}} & upper_first[k*GROUP+:GROUP];
      cand_after_next[k*GROUP+:GROUP] = {GROUP{cand_skip[k]}} |
                                        ({GROUP{cand_take[k]}} & cand_after[k*GROUP+:GROUP]);
      upper_after_next[k*GROUP+:GROUP] = {GROUP{upper_skip[k]}} |
                                         ({GROUP{upper_take[k]}} & upper_after[k*GROUP+:GROUP]);
      cand_cal_port = cand_cal_port | ({PORT_W{cand_take[k]}} & cand_port[k*PORT_W+:PORT_W]);
      upper_cal_port = upper_cal_port | ({PORT_W{upper_take[k]}} & upper_port[k*PORT_W+:PORT_W]);
      cand_onehot = cand_onehot |
                    ({NUM_PORTS{cand_take[k]}} & cand_hot_port[k*NUM_PORTS+:NUM_PORTS]);
      upper_onehot = upper_onehot |
                     ({NUM_PORTS{upper_take[k]}} & upper_hot_port[k*NUM_PORTS+:NUM_PORTS]);
    end
  end

  wire [    SLOTS-1:0] slot_grant = wrap ? cand_grant : upper_grant;
  wire [    SLOTS-1:0] after_next = wrap ? cand_after_next : upper_after_next;
  wire [   PORT_W-1:0] cal_port = wrap ? cand_cal_port : upper_cal_port;

  // Whether the search finds a slot follows from the ports alone.
  wire                 cal_found = |(port_cand & has_slot_reg);
  wire [NUM_PORTS-1:0] cal_onehot = wrap ? cand_onehot : upper_onehot;

  // ==========================================================================
  // Claims
  // ==========================================================================
  // A slot passed while its port is in its window becomes a claim. A port
  // with a claim goes ahead of the calendar once its window ends, lowest port
  // first, and the pointer then stays put.
  wire [NUM_PORTS-1:0] claim_held;

  genvar p;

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

  wire [NUM_PORTS-1:0] blocked = elig_reg & port_busy;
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

  // Every claim lapses at a calendar load. The clear is held in the two
  // cycles after the strobe, where the passes of the old search are counted
  // against the new slot masks.
  reg  claim_clear_reg;
  wire claim_clear_en = load_late_en | claim_clear_reg;

  always @(posedge clk) begin
    if (!rst_n) claim_clear_reg <= 1'b0;
    else if (claim_clear_en) claim_clear_reg <= load_late_en;
  end

  // Claims are counted a cycle after the pass, while the port is still in
  // its window.
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_claim
      wire    [        SLOTS-1:0] hits = passed_reg & own_reg[p*SLOTS+:SLOTS];

      // Count of the passed slots, saturating in a tree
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

      reg  [CLAIM_W-1:0] claim_reg;
      reg                held_reg;

      // Both sums are formed from flops, so the search's take only selects.
      wire               adding = pass_valid_reg & blocked_reg[p];
      wire [CLAIM_W-1:0] added = adding ? tally[CLAIM_W-1:0] : {CLAIM_W{1'b0}};
      wire [  CLAIM_W:0] total = {1'b0, claim_reg} + {1'b0, added};
      wire [CLAIM_W-1:0] kept = saturate(total);
      wire [CLAIM_W-1:0] spent = saturate(total - 1'b1);
      wire               lapse = claim_clear_reg | (~elig_reg[p] & ~port_busy[p]);
      wire [CLAIM_W-1:0] claim_next = lapse ? {CLAIM_W{1'b0}} : claim_take[p] ? spent : kept;
      wire               held_next = ~lapse & (claim_take[p] ? |spent : |kept);
      wire               claim_en = claim_next != claim_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          claim_reg <= {CLAIM_W{1'b0}};
          held_reg  <= 1'b0;
        end else if (claim_en) begin
          claim_reg <= claim_next;
          held_reg  <= held_next;
        end
      end
      assign claim_held[p] = held_reg;
    end
  endgenerate

  // Slots owned by any of the given ports
  function automatic [SLOTS-1:0] owned_slots;
    input [NUM_PORTS*SLOTS-1:0] own;
    input [NUM_PORTS-1:0] ports;
    integer port;
    begin
      owned_slots = {SLOTS{1'b0}};
      for (port = 0; port < NUM_PORTS; port = port + 1) begin
        owned_slots = owned_slots | (own[port*SLOTS+:SLOTS] & {SLOTS{ports[port]}});
      end
    end
  endfunction

  function automatic [CLAIM_W-1:0] saturate;
    input [CLAIM_W:0] value;
    begin
      saturate = (value > {1'b0, CLAIM_MAX}) ? CLAIM_MAX : value[CLAIM_W-1:0];
    end
  endfunction

  // OR of the lower bits of an 8-bit group
  function automatic [GROUP-1:0] group_below;
    input [GROUP-1:0] bits;
    integer b;
    integer l;
    begin
      for (b = 0; b < GROUP; b = b + 1) begin
        group_below[b] = 1'b0;
        for (l = 0; l < b; l = l + 1) group_below[b] = group_below[b] | bits[l];
      end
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

  assign port_grant = claim_any ? claim_take : cal_onehot;

  assign port_next  = claim_any ? claim_port : cal_port;
  wire window_en = eval | (|port_busy);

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

  wire sel_valid_en = eval | sel_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) sel_valid_reg <= 1'b0;
    else if (sel_valid_en) sel_valid_reg <= eval;
  end

  always @(posedge clk) begin
    if (eval) sel_port_reg <= port_next;
  end

  assign grant     = port_grant;
  assign sel_valid = sel_valid_reg;
  assign sel_port  = sel_port_reg;

endmodule
