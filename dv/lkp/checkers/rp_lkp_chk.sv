// ============================================================================
// rp_lkp_chk.sv : lookup block port rules and cover points
// ============================================================================
`include "rp_lkp_defs.vh"

module rp_lkp_chk #(
    parameter VRFS        = 16,
    parameter TRIE_LEVELS = 11,
    parameter ACL_LEVELS  = 8,
    parameter BUCKETS     = 1024,
    parameter QUEUE_DEPTH = 4,
    parameter FORCE_WAIT  = 16
) (
    input logic         clk,
    input logic         rst_n,
    input logic         s_key_valid,
    input logic         s_key_ready,
    input logic [ 15:0] s_key_tag,
    input logic         s_key_family,
    input logic [  3:0] s_key_vrf,
    input logic [127:0] s_key_src,
    input logic [127:0] s_key_dst,
    input logic [  7:0] s_key_proto,
    input logic [ 15:0] s_key_sport,
    input logic [ 15:0] s_key_dport,
    input logic         s_key_l4_valid,
    input logic [  5:0] s_key_dscp,
    input logic [  7:0] s_key_flags,
    input logic [  4:0] s_key_port,
    input logic         m_result_valid,
    input logic         m_result_ready,
    input logic [ 15:0] m_result_tag,
    input logic         m_result_route_hit,
    input logic [  7:0] m_result_route_len,
    input logic [ 15:0] m_result_route_data,
    input logic         m_result_acl_hit,
    input logic [ 11:0] m_result_acl_rule,
    input logic [ 15:0] m_result_acl_action,
    input logic         m_result_error,
    input logic [  7:0] m_result_seq,
    input logic         s_apb_psel,
    input logic         s_apb_penable,
    input logic         s_apb_pwrite,
    input logic [ 11:0] s_apb_paddr,
    input logic [ 31:0] s_apb_pwdata,
    input logic [  3:0] s_apb_pstrb,
    input logic [  2:0] s_apb_pprot,
    input logic [ 31:0] s_apb_prdata,
    input logic         s_apb_pready,
    input logic         s_apb_pslverr
);

  // verilog_format: off
  localparam int LATENCY      = 3 * TRIE_LEVELS + 2 + 3;
  localparam int FIFO_DEPTH   = LATENCY + 4;
  localparam int RING         = 128;
  localparam int APB_WAIT_MAX = QUEUE_DEPTH * (FORCE_WAIT + 2) + 2 * LATENCY;
  localparam int LAUNCH_SLACK = 3;
  // verilog_format: on

  // ==========================================================================
  // Cycle count and handshakes
  // ==========================================================================
  logic [31:0] now;
  logic        key_take;
  logic        result_take;
  logic        apb_done;
  logic        apb_first;
  logic [11:0] apb_word;

  assign key_take    = rst_n && s_key_valid && s_key_ready;
  assign result_take = rst_n && m_result_valid && m_result_ready;
  assign apb_done    = rst_n && s_apb_psel && s_apb_penable && s_apb_pready;
  assign apb_word    = {s_apb_paddr[11:2], 2'b00};

  // Outputs are unknown until the first clock edge of the reset
  logic started;

  initial begin
    now     = '0;
    started = 1'b0;
  end

  always @(posedge clk) begin
    now     <= now + 1;
    started <= 1'b1;
  end

  // ==========================================================================
  // Keys in flight
  // ==========================================================================
  logic [15:0] ring_tag    [RING];
  logic [31:0] ring_accept [RING];
  logic [ 6:0] ring_write;
  logic [ 6:0] ring_read;
  logic [ 7:0] in_flight;
  logic        head_exists;
  logic [15:0] head_tag;
  logic [31:0] head_due;

  assign head_exists = in_flight != 0;
  assign head_tag    = ring_tag[ring_read];
  assign head_due    = ring_accept[ring_read] + 32'(LATENCY);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_write <= '0;
      ring_read  <= '0;
      in_flight  <= '0;
    end else begin
      if (key_take) begin
        ring_tag[ring_write]    <= s_key_tag;
        ring_accept[ring_write] <= now;
        ring_write              <= ring_write + 1'b1;
      end
      if (result_take) ring_read <= ring_read + 1'b1;
      in_flight <= in_flight + 8'(key_take) - 8'(result_take);
    end
  end

  // ==========================================================================
  // Credits
  // ==========================================================================
  // The early count returns a credit in the cycle after its result leaves
  // and the late count three cycles after, so a check of "credits
  // exhausted" holds whichever of the two the block uses.
  logic [7:0] credits_early;
  logic [7:0] credits_late;
  logic [2:0] pop_history;
  logic       credits_out;

  assign credits_out = credits_late >= 8'(FIFO_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits_early <= '0;
      credits_late  <= '0;
      pop_history   <= '0;
    end else begin
      pop_history   <= {pop_history[1:0], result_take};
      credits_early <= credits_early + 8'(key_take) - 8'(result_take);
      credits_late  <= credits_late + 8'(key_take) - 8'(pop_history[1]);
    end
  end

  // ==========================================================================
  // Result FIFO level, from acceptance times
  // ==========================================================================
  logic [LATENCY-1:0] take_history;
  logic [        7:0] fifo_level;
  logic [       31:0] fifo_full_last;
  logic               fifo_full_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_history   <= '0;
      fifo_level     <= '0;
      fifo_full_seen <= 1'b0;
    end else begin
      take_history <= {take_history[LATENCY-2:0], key_take};
      fifo_level   <= fifo_level + 8'(take_history[LATENCY-2]) - 8'(result_take);
      if (fifo_level >= 8'(FIFO_DEPTH)) begin
        fifo_full_last <= now;
        fifo_full_seen <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Commands written and forced slots
  // ==========================================================================
  // A command counts as launched at the first cycle with no key taken once
  // LAUNCH_SLACK cycles have passed since its write, or at a forced slot.
  logic [31:0] pending_time [8];
  logic [ 3:0] pending;
  logic [ 4:0] key_run;
  logic        cmd_push;
  logic        forced;
  logic        launch_guess;

  assign cmd_push = apb_done && s_apb_pwrite && !s_apb_pslverr && apb_word == `RP_LKP_REG_CMD;
  assign forced = rst_n && !s_key_ready && !credits_out;
  assign launch_guess = rst_n && !key_take && pending != 0 &&
      (forced || pending_time[0] + LAUNCH_SLACK <= now);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      key_run <= '0;
    end else begin
      if (launch_guess) begin
        for (int i = 0; i < 7; i++) pending_time[i] <= pending_time[i+1];
        if (cmd_push) pending_time[pending-1] <= now;
        pending <= pending - 1'b1 + 4'(cmd_push);
      end else if (cmd_push) begin
        pending_time[pending] <= now;
        pending <= pending + 1'b1;
      end
      key_run <= key_take ? (key_run == 5'h1F ? key_run : key_run + 1'b1) : '0;
    end
  end

  // ==========================================================================
  // Register bus shadow
  // ==========================================================================
  logic [  31:0] stage0;
  logic [   7:0] cmd_count;
  logic [   1:0] cmd_op_of     [256];
  logic [   4:0] cmd_ram_of    [256];
  logic [   7:0] commits_before[256];
  logic [  15:0] slot_prio     [  4] [BUCKETS];
  logic [  11:0] slot_rule     [  4] [BUCKETS];
  logic [   1:0] slot_live     [  4] [BUCKETS];
  logic [   1:0] cmd_op;
  logic [   4:0] cmd_ram;
  logic [  15:0] cmd_addr;
  logic          slot_write;
  logic          tie_made;
  logic [   1:0] tie_slot;
  logic [   7:0] apb_waits;
  logic          apb_access;
  logic [4095:0] tie_rule;

  assign cmd_op = s_apb_pwdata[25:24];
  assign cmd_ram = s_apb_pwdata[20:16];
  assign cmd_addr = s_apb_pwdata[15:0];
  assign slot_write = cmd_push && cmd_op == `RP_LKP_OP_WRITE && cmd_ram >= `RP_LKP_RAM_SLOT0 &&
      cmd_ram < `RP_LKP_RAM_SLOT0 + 5'd4;
  assign apb_access = s_apb_psel && s_apb_penable;
  assign apb_first = s_apb_psel && !s_apb_penable;

  // Live bits sit in STAGE0, priority and rule ID in STAGE12 and STAGE13
  logic [31:0] stage12;
  logic [31:0] stage13;
  logic [15:0] staged_prio;
  logic [11:0] staged_rule;
  logic        stage_write;

  assign stage_write = apb_done && s_apb_pwrite && !s_apb_pslverr;
  assign staged_prio = stage12[25:10];
  assign staged_rule = {stage13[5:0], stage12[31:26]};

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strobe);
    for (int b = 0; b < 4; b++) if (strobe[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  always_ff @(posedge clk) begin
    if (stage_write && apb_word == `RP_LKP_REG_STAGE)
      stage0 <= merge(stage0, s_apb_pwdata, s_apb_pstrb);
    if (stage_write && apb_word == `RP_LKP_REG_STAGE + 12'd48)
      stage12 <= merge(stage12, s_apb_pwdata, s_apb_pstrb);
    if (stage_write && apb_word == `RP_LKP_REG_STAGE + 12'd52)
      stage13 <= merge(stage13, s_apb_pwdata, s_apb_pstrb);
  end

  always_comb begin
    tie_made = 1'b0;
    tie_slot = '0;
    for (int s = 0; s < 4; s++) begin
      if (slot_write && 5'(s) != cmd_ram - `RP_LKP_RAM_SLOT0 && cmd_addr < 16'(BUCKETS) &&
          (slot_live[s][cmd_addr[$clog2(
              BUCKETS
          )-1:0]] & stage0[1:0]) != 2'b00 && slot_prio[s][cmd_addr[$clog2(
              BUCKETS
          )-1:0]] == staged_prio && slot_rule[s][cmd_addr[$clog2(
              BUCKETS
          )-1:0]] != staged_rule) begin
        tie_made = 1'b1;
        tie_slot = 2'(s);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_count <= '0;
      commits_before[0] <= '0;
      apb_waits <= '0;
      tie_rule <= '0;
    end else begin
      if (cmd_push) begin
        cmd_op_of[cmd_count] <= cmd_op;
        cmd_ram_of[cmd_count] <= cmd_ram;
        cmd_count <= cmd_count + 1'b1;
        commits_before[cmd_count+1'b1] <= commits_before[cmd_count] +
            8'(cmd_op == `RP_LKP_OP_COMMIT);
      end
      if (slot_write && cmd_addr < 16'(BUCKETS)) begin
        slot_prio[cmd_ram-`RP_LKP_RAM_SLOT0][cmd_addr[$clog2(BUCKETS)-1:0]] <= staged_prio;
        slot_rule[cmd_ram-`RP_LKP_RAM_SLOT0][cmd_addr[$clog2(BUCKETS)-1:0]] <= staged_rule;
        slot_live[cmd_ram-`RP_LKP_RAM_SLOT0][cmd_addr[$clog2(BUCKETS)-1:0]] <= stage0[1:0];
      end
      if (tie_made) begin
        tie_rule[staged_rule] <= 1'b1;
        tie_rule[slot_rule[tie_slot][cmd_addr[$clog2(BUCKETS)-1:0]]] <= 1'b1;
      end
      apb_waits <= (apb_access && !s_apb_pready) ? apb_waits + 1'b1 : '0;
    end
  end

  // ==========================================================================
  // Result pairs
  // ==========================================================================
  logic [ 7:0] last_seq;
  logic [31:0] last_accept;
  logic        last_valid;
  logic [ 7:0] between;
  logic        between_commit;
  logic [ 1:0] one_op;
  logic [ 4:0] one_ram;
  logic [31:0] head_accept;
  logic        switch_between_levels;
  logic        commit_full;

  assign head_accept = ring_accept[ring_read];
  assign between = m_result_seq - last_seq;
  assign one_op = cmd_op_of[last_seq];
  assign one_ram = cmd_ram_of[last_seq];

  assign between_commit = commits_before[m_result_seq] != commits_before[last_seq];

  // A trie write sits between the two lookups, and the lookup behind read
  // level 0 before the write reached its level and the written level after
  assign switch_between_levels = result_take && last_valid && between == 8'd1 &&
      one_op == `RP_LKP_OP_WRITE && one_ram != 5'd0 && one_ram < 5'(TRIE_LEVELS) &&
      head_accept - last_accept <= 32'(3) * 32'(one_ram) && m_result_route_hit &&
      32'(m_result_route_len) > 32'(6) * 32'(one_ram);

  assign commit_full = result_take && last_valid && between != 0 && between_commit &&
      fifo_full_seen && fifo_full_last >= last_accept && fifo_full_last <= head_accept;

  always_ff @(posedge clk) begin
    if (!rst_n) last_valid <= 1'b0;
    else if (result_take) begin
      last_seq    <= m_result_seq;
      last_accept <= head_accept;
      last_valid  <= 1'b1;
    end
  end

  // ==========================================================================
  // Error capture reads
  // ==========================================================================
  logic       err_read;
  logic       err_side;
  logic [1:0] err_kind;
  logic [3:0] err_level;

  assign err_read = apb_done && !s_apb_pwrite && apb_word == `RP_LKP_REG_ERR_INFO &&
      s_apb_prdata[0];
  assign err_side = s_apb_prdata[1];
  assign err_kind = s_apb_prdata[3:2];
  assign err_level = s_apb_prdata[7:4];

  // ==========================================================================
  // Reset edges
  // ==========================================================================
  logic rst_n_before;
  logic reset_rose;

  always_ff @(posedge clk) rst_n_before <= rst_n;
  assign reset_rose = rst_n && !rst_n_before;

  // ==========================================================================
  // Handshake rules
  // ==========================================================================
  a_key_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_key_valid && !s_key_ready |=> s_key_valid && $stable(
      {s_key_tag, s_key_family, s_key_vrf,
      s_key_src, s_key_dst, s_key_proto, s_key_sport, s_key_dport, s_key_l4_valid, s_key_dscp,
      s_key_flags, s_key_port}
  ))
  else $error("s_key dropped or changed before it was taken");

  a_result_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_result_valid && !m_result_ready |=> m_result_valid && $stable(
      {m_result_tag,
      m_result_route_hit, m_result_route_len, m_result_route_data, m_result_acl_hit,
      m_result_acl_rule, m_result_acl_action, m_result_error, m_result_seq}
  ))
  else $error("m_result dropped or changed before it was taken");

  a_reset_quiet :
  assert property (@(posedge clk) started && !rst_n |-> !s_key_ready && !m_result_valid &&
      !s_apb_pready)
  else
    $error(
        "in reset: s_key_ready %b, m_result_valid %b, s_apb_pready %b",
        $sampled(
            s_key_ready
        ),
        $sampled(
            m_result_valid
        ),
        $sampled(
            s_apb_pready
        )
    );

  a_ready_after_reset :
  assert property (@(posedge clk) reset_rose |-> s_key_ready)
  else $error("s_key_ready low in the first cycle after reset");

  // ==========================================================================
  // s_key_ready low only for credits or a forced command slot
  // ==========================================================================
  a_ready_low_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      forced |-> key_run >= 5'(FORCE_WAIT - 1) && pending != 0)
  else
    $error(
        "s_key_ready low with credits free, %0d keys in a row and %0d commands pending",
        key_run,
        pending
    );

  a_credits :
  assert property (@(posedge clk) disable iff (!rst_n) key_take |-> credits_early < 8'(FIFO_DEPTH))
  else $error("key taken with every result credit out");

  // ==========================================================================
  // Result order and latency
  // ==========================================================================
  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_result_valid |-> head_exists)
  else $error("result with no key in flight");

  a_result_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_result_valid && head_exists |-> m_result_tag == head_tag)
  else $error("result tag %h, expected %h", m_result_tag, head_tag);

  a_result_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_result_valid && head_exists |-> now >= head_due)
  else $error("result for tag %h before its latency", head_tag);

  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_exists && now == head_due |-> m_result_valid)
  else $error("no result for tag %h at %0d cycles with the FIFO empty", head_tag, LATENCY);

  // ==========================================================================
  // APB4
  // ==========================================================================
  a_apb_enable_sel :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_penable |-> s_apb_psel)
  else $error("PENABLE without PSEL");

  a_apb_setup :
  assert property (@(posedge clk) disable iff (!rst_n) apb_first |=> apb_access)
  else $error("APB setup phase not followed by an access phase");

  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_access && !s_apb_pready |=> apb_access && $stable(
      {s_apb_paddr, s_apb_pwrite, s_apb_pwdata, s_apb_pstrb, s_apb_pprot}
  ))
  else $error("APB transfer changed in its access phase");

  a_apb_end :
  assert property (@(posedge clk) disable iff (!rst_n) apb_done |=> !s_apb_penable)
  else $error("PENABLE held after the transfer completed");

  a_apb_error_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_access && s_apb_pslverr |-> s_apb_pready)
  else $error("PSLVERR without PREADY");

  a_apb_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n) apb_first |=> !s_apb_pready)
  else $error("APB access with no wait state");

  a_apb_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) apb_waits < 8'(APB_WAIT_MAX))
  else $error("APB access waited %0d cycles", apb_waits);

  a_apb_plain_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_access && apb_waits == 8'd1 && apb_word != `RP_LKP_REG_CMD &&
      !(apb_word >= `RP_LKP_REG_RT_NODE && apb_word < `RP_LKP_REG_ACL_DEFAULT + 12'd8)
      |-> s_apb_pready)
  else $error("APB access to %h took more than one wait state", apb_word);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // Each point is a cover property for the coverage data and a count of its
  // own, since a cover's pass statement runs in Verilator only with user
  // coverage built in.
  logic seen_forced_bubble;
  logic seen_credits_out;
  logic seen_commit_fifo_full;
  logic seen_switch_between_levels;
  logic seen_queue_full;
  logic seen_slot_one_bank;
  logic seen_priority_tie_bucket;
  logic seen_priority_tie_result;
  logic seen_error_trie_level_range;
  logic seen_error_result_range;
  logic seen_error_trie_last_level;
  logic seen_error_acl_level_range;
  logic seen_error_bucket_range;
  logic seen_error_acl_node;
  logic seen_reset_key_first;
  logic seen_reset_apb_first;
  logic seen_reset_in_flight;
  logic seen_reset_commands_pending;

  assign seen_forced_bubble = rst_n && forced && s_key_valid;
  assign seen_credits_out = rst_n && !s_key_ready && credits_out;
  assign seen_commit_fifo_full = commit_full;
  assign seen_switch_between_levels = switch_between_levels;
  assign seen_queue_full = rst_n && apb_access && apb_word == `RP_LKP_REG_CMD && s_apb_pwrite &&
      apb_waits >= 8'd2;
  assign seen_slot_one_bank = slot_write && (stage0[1:0] == 2'b01 || stage0[1:0] == 2'b10);
  assign seen_priority_tie_bucket = tie_made;
  assign seen_priority_tie_result = result_take && m_result_acl_hit && tie_rule[m_result_acl_rule];
  assign seen_error_trie_level_range = err_read && !err_side && err_kind == 2'd0 &&
      err_level != 4'hF;
  assign seen_error_result_range = err_read && !err_side && err_kind == 2'd0 && err_level == 4'hF;
  assign seen_error_trie_last_level = err_read && !err_side && err_kind == 2'd1;
  assign seen_error_acl_level_range = err_read && err_side && err_kind == 2'd0 && err_level != 4'hF;
  assign seen_error_bucket_range = err_read && err_side && err_kind == 2'd0 && err_level == 4'hF;
  assign seen_error_acl_node = err_read && err_side && err_kind == 2'd2;
  assign seen_reset_key_first = reset_rose && key_take;
  assign seen_reset_apb_first = reset_rose && apb_first;
  assign seen_reset_in_flight = !rst_n && rst_n_before && in_flight != 0;
  assign seen_reset_commands_pending = !rst_n && rst_n_before && pending != 0;

  cp_forced_bubble :
  cover property (@(posedge clk) seen_forced_bubble);
  cp_credits_out :
  cover property (@(posedge clk) seen_credits_out);
  cp_commit_fifo_full :
  cover property (@(posedge clk) seen_commit_fifo_full);
  cp_switch_between_levels :
  cover property (@(posedge clk) seen_switch_between_levels);
  cp_queue_full :
  cover property (@(posedge clk) seen_queue_full);
  cp_slot_one_bank :
  cover property (@(posedge clk) seen_slot_one_bank);
  cp_priority_tie_bucket :
  cover property (@(posedge clk) seen_priority_tie_bucket);
  cp_priority_tie_result :
  cover property (@(posedge clk) seen_priority_tie_result);
  cp_error_trie_level_range :
  cover property (@(posedge clk) seen_error_trie_level_range);
  cp_error_result_range :
  cover property (@(posedge clk) seen_error_result_range);
  cp_error_trie_last_level :
  cover property (@(posedge clk) seen_error_trie_last_level);
  cp_error_acl_level_range :
  cover property (@(posedge clk) seen_error_acl_level_range);
  cp_error_bucket_range :
  cover property (@(posedge clk) seen_error_bucket_range);
  cp_error_acl_node :
  cover property (@(posedge clk) seen_error_acl_node);
  cp_reset_key_first :
  cover property (@(posedge clk) seen_reset_key_first);
  cp_reset_apb_first :
  cover property (@(posedge clk) seen_reset_apb_first);
  cp_reset_in_flight :
  cover property (@(posedge clk) seen_reset_in_flight);
  cp_reset_commands_pending :
  cover property (@(posedge clk) seen_reset_commands_pending);

  always @(posedge clk) begin
    if (seen_forced_bubble) rp_lkp_cover_pkg::hit("cp_forced_bubble");
    if (seen_credits_out) rp_lkp_cover_pkg::hit("cp_credits_out");
    if (seen_commit_fifo_full) rp_lkp_cover_pkg::hit("cp_commit_fifo_full");
    if (seen_switch_between_levels) rp_lkp_cover_pkg::hit("cp_switch_between_levels");
    if (seen_queue_full) rp_lkp_cover_pkg::hit("cp_queue_full");
    if (seen_slot_one_bank) rp_lkp_cover_pkg::hit("cp_slot_one_bank");
    if (seen_priority_tie_bucket) rp_lkp_cover_pkg::hit("cp_priority_tie_bucket");
    if (seen_priority_tie_result) rp_lkp_cover_pkg::hit("cp_priority_tie_result");
    if (seen_error_trie_level_range) rp_lkp_cover_pkg::hit("cp_error_trie_level_range");
    if (seen_error_result_range) rp_lkp_cover_pkg::hit("cp_error_result_range");
    if (seen_error_trie_last_level) rp_lkp_cover_pkg::hit("cp_error_trie_last_level");
    if (seen_error_acl_level_range) rp_lkp_cover_pkg::hit("cp_error_acl_level_range");
    if (seen_error_bucket_range) rp_lkp_cover_pkg::hit("cp_error_bucket_range");
    if (seen_error_acl_node) rp_lkp_cover_pkg::hit("cp_error_acl_node");
    if (seen_reset_key_first) rp_lkp_cover_pkg::hit("cp_reset_key_first");
    if (seen_reset_apb_first) rp_lkp_cover_pkg::hit("cp_reset_apb_first");
    if (seen_reset_in_flight) rp_lkp_cover_pkg::hit("cp_reset_in_flight");
    if (seen_reset_commands_pending) rp_lkp_cover_pkg::hit("cp_reset_commands_pending");
  end

endmodule

bind rp_lkp rp_lkp_chk #(
    .VRFS       (VRFS),
    .TRIE_LEVELS(TRIE_LEVELS),
    .ACL_LEVELS (ACL_LEVELS),
    .BUCKETS    (BUCKETS),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .FORCE_WAIT (FORCE_WAIT)
) u_lkp_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_key_valid        (s_key_valid),
    .s_key_ready        (s_key_ready),
    .s_key_tag          (s_key_tag),
    .s_key_family       (s_key_family),
    .s_key_vrf          (s_key_vrf),
    .s_key_src          (s_key_src),
    .s_key_dst          (s_key_dst),
    .s_key_proto        (s_key_proto),
    .s_key_sport        (s_key_sport),
    .s_key_dport        (s_key_dport),
    .s_key_l4_valid     (s_key_l4_valid),
    .s_key_dscp         (s_key_dscp),
    .s_key_flags        (s_key_flags),
    .s_key_port         (s_key_port),
    .m_result_valid     (m_result_valid),
    .m_result_ready     (m_result_ready),
    .m_result_tag       (m_result_tag),
    .m_result_route_hit (m_result_route_hit),
    .m_result_route_len (m_result_route_len),
    .m_result_route_data(m_result_route_data),
    .m_result_acl_hit   (m_result_acl_hit),
    .m_result_acl_rule  (m_result_acl_rule),
    .m_result_acl_action(m_result_acl_action),
    .m_result_error     (m_result_error),
    .m_result_seq       (m_result_seq),
    .s_apb_psel         (s_apb_psel),
    .s_apb_penable      (s_apb_penable),
    .s_apb_pwrite       (s_apb_pwrite),
    .s_apb_paddr        (s_apb_paddr),
    .s_apb_pwdata       (s_apb_pwdata),
    .s_apb_pstrb        (s_apb_pstrb),
    .s_apb_pprot        (s_apb_pprot),
    .s_apb_prdata       (s_apb_prdata),
    .s_apb_pready       (s_apb_pready),
    .s_apb_pslverr      (s_apb_pslverr)
);
