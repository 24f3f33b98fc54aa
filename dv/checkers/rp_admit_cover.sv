// ============================================================================
// rp_admit_cover.sv : admission cover points
// ============================================================================

`include "rp_tm_defs.vh"

module rp_admit_cover #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              s_enq_valid,
    input logic                                              s_enq_ready,
    input logic [                     $clog2(NUM_PORTS)-1:0] s_enq_port,
    input logic [                            `RP_PRIO_W-1:0] s_enq_prio,
    input logic [                (1<<$clog2(NUM_PORTS))-1:0] s_enq_dest,
    input logic                                              m_dec_valid,
    input logic                                              m_dec_ready,
    input logic                                              m_dec_drop,
    input logic [                             NUM_PORTS-1:0] m_dec_dest,
    input logic [               $clog2(QUEUES_PER_PORT)-1:0] m_dec_queue,
    input logic                                              ird_valid,
    input logic [                     $clog2(NUM_PORTS)-1:0] ird_port,
    input logic [                              `RP_PG_W-1:0] ird_pg,
    input logic                                              irw_valid,
    input logic [                     $clog2(NUM_PORTS)-1:0] irw_port,
    input logic [                              `RP_PG_W-1:0] irw_pg,
    input logic                                              advance,
    input logic                                              pre_valid,
    input logic [        $clog2(NUM_PORTS*`RP_NUM_PRIO)-1:0] pre_grp,
    input logic                                              commit_live,
    input logic [        $clog2(NUM_PORTS*`RP_NUM_PRIO)-1:0] charge_grp,
    input logic [             NUM_PORTS*QUEUES_PER_PORT-1:0] q_dropmode,
    input logic [                       $clog2(NUM_CELLS):0] cfg_shared_size,
    input logic [`RP_NUM_PROFILES*($clog2(NUM_CELLS)+1)-1:0] cfg_prof_min,
    input logic [             NUM_PORTS*QUEUES_PER_PORT-1:0] evt_q_drop,
    input logic [             NUM_PORTS*QUEUES_PER_PORT-1:0] evt_q_mark,
    input logic                                              evt_malformed,
    input logic                                              evt_lossless_drop,
    input logic                                              evt_copy_drop,
    input logic [                       $clog2(NUM_CELLS):0] stat_shared_used
);

  // Shared width table, not every entry is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam GROUP_W = PORT_W + `RP_PRIO_W;

  // ==========================================================================
  // Requests in flight
  // ==========================================================================
  // Every request gets one decision, in order, so the requested bitmap of
  // the decision on m_dec is the oldest one kept here.
  logic [NUM_PORTS-1:0] requested         [$];
  logic [NUM_PORTS-1:0] head_requested;
  logic [NUM_PORTS-1:0] dest_dropmode;
  logic [NUM_PORTS-1:0] failed;
  logic                 decision;
  logic                 multicast_request;
  logic                 single_admit;

  always @(posedge clk) begin
    if (!rst_n) begin
      requested.delete();
    end else begin
      if (m_dec_valid && m_dec_ready && requested.size() > 0) void'(requested.pop_front());
      if (s_enq_valid && s_enq_ready) requested.push_back(s_enq_dest[NUM_PORTS-1:0]);
    end
  end

  always_comb begin
    head_requested = (requested.size() > 0) ? requested[0] : '0;
    for (int p = 0; p < NUM_PORTS; p++)
    dest_dropmode[p] = q_dropmode[p*QUEUES_PER_PORT+int'(m_dec_queue)];
  end

  assign decision          = m_dec_valid && m_dec_ready && !m_dec_drop;
  assign failed            = head_requested & ~m_dec_dest;
  assign multicast_request = $countones(head_requested) >= 2;
  assign single_admit      = $countones(m_dec_dest) == 1;

  // ==========================================================================
  // Drops and marks
  // ==========================================================================
  cp_drop_malformed :
  cover property (@(posedge clk) disable iff (!rst_n) evt_malformed)
    rp_cover_pkg::hit("cp_drop_malformed");

  cp_drop_lossless :
  cover property (@(posedge clk) disable iff (!rst_n) evt_lossless_drop)
    rp_cover_pkg::hit("cp_drop_lossless");

  cp_drop_copy_pool :
  cover property (@(posedge clk) disable iff (!rst_n) evt_copy_drop)
    rp_cover_pkg::hit("cp_drop_copy_pool");

  cp_drop_dropmode_arrival :
  cover property (@(posedge clk) disable iff (!rst_n) (evt_q_drop & q_dropmode) != '0)
    rp_cover_pkg::hit("cp_drop_dropmode_arrival");

  cp_drop_egress_threshold :
  cover property (@(posedge clk) disable iff (!rst_n) decision && (failed & ~dest_dropmode) != '0)
    rp_cover_pkg::hit("cp_drop_egress_threshold");

  cp_mc_single_by_threshold :
  cover property (@(posedge clk) disable iff (!rst_n)
      decision && multicast_request && single_admit && (failed & ~dest_dropmode) != '0)
    rp_cover_pkg::hit("cp_mc_single_by_threshold");

  cp_mark :
  cover property (@(posedge clk) disable iff (!rst_n) evt_q_mark != '0)
    rp_cover_pkg::hit("cp_mark");

  // ==========================================================================
  // Releases meeting requests of one ingress group
  // ==========================================================================
  logic [GROUP_W-1:0] request_group[1:2];
  logic               request_seen [1:2];
  logic [GROUP_W-1:0] group_d;
  logic [GROUP_W-1:0] group_w;

  assign group_d = {ird_port, ird_pg};
  assign group_w = {irw_port, irw_pg};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_seen[1] <= 1'b0;
      request_seen[2] <= 1'b0;
    end else begin
      request_seen[1]  <= s_enq_valid && s_enq_ready;
      request_group[1] <= {s_enq_port, s_enq_prio};
      request_seen[2]  <= request_seen[1];
      request_group[2] <= request_group[1];
    end
  end

  cp_release_d_next_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
      request_seen[1] && ird_valid && group_d == request_group[1])
    rp_cover_pkg::hit("cp_release_d_next_cycle");

  cp_release_w_next_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
      request_seen[1] && irw_valid && group_w == request_group[1])
    rp_cover_pkg::hit("cp_release_w_next_cycle");

  cp_release_in_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
      request_seen[2] && ((ird_valid && group_d == request_group[2]) ||
                          (irw_valid && group_w == request_group[2])))
    rp_cover_pkg::hit("cp_release_in_commit");

  cp_two_releases_one_group :
  cover property (@(posedge clk) disable iff (!rst_n) ird_valid && irw_valid && group_d == group_w)
    rp_cover_pkg::hit("cp_two_releases_one_group");

  cp_two_releases_meet_request :
  cover property (@(posedge clk) disable iff (!rst_n)
      ird_valid && irw_valid && group_d == group_w &&
      ((request_seen[1] && group_d == request_group[1]) ||
       (request_seen[2] && group_d == request_group[2])))
    rp_cover_pkg::hit("cp_two_releases_meet_request");

  // A dequeue release read while its own group is charged takes the charged
  // counts, and the next commit of another group does not absorb it.
  logic               release_seen;
  logic [GROUP_W-1:0] release_group;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_seen <= 1'b0;
    end else begin
      release_seen  <= ird_valid;
      release_group <= group_d;
    end
  end

  cp_release_behind_charge :
  cover property (@(posedge clk) disable iff (!rst_n)
      release_seen && commit_live && charge_grp == release_group &&
      advance && pre_valid && pre_grp != release_group)
    rp_cover_pkg::hit("cp_release_behind_charge");

  // ==========================================================================
  // Review cases
  // ==========================================================================
  logic [`RP_NUM_PROFILES*CNT_W-1:0] prof_min_before;

  always_ff @(posedge clk) prof_min_before <= cfg_prof_min;

  cp_nc_full_pool :
  cover property (@(posedge clk) disable iff (!rst_n)
      decision && stat_shared_used >= cfg_shared_size && int'(m_dec_queue) == NC_QUEUE)
    rp_cover_pkg::hit("cp_nc_full_pool");

  cp_min_change_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_prof_min != prof_min_before && stat_shared_used != '0)
    rp_cover_pkg::hit("cp_min_change_held");

endmodule

bind rp_admit rp_admit_cover #(
    .NUM_PORTS      (NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT),
    .CLASS_GROUPS   (CLASS_GROUPS),
    .NUM_CELLS      (NUM_CELLS),
    .COPY_ENTRIES   (COPY_ENTRIES)
) u_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_enq_valid      (s_enq_valid),
    .s_enq_ready      (s_enq_ready),
    .s_enq_port       (s_enq_port),
    .s_enq_prio       (s_enq_prio),
    .s_enq_dest       (s_enq_dest),
    .m_dec_valid      (m_dec_valid),
    .m_dec_ready      (m_dec_ready),
    .m_dec_drop       (m_dec_drop),
    .m_dec_dest       (m_dec_dest),
    .m_dec_queue      (m_dec_queue),
    .ird_valid        (ird_valid),
    .ird_port         (ird_port),
    .ird_pg           (ird_pg),
    .irw_valid        (irw_valid),
    .irw_port         (irw_port),
    .irw_pg           (irw_pg),
    .advance          (advance),
    .pre_valid        (pre_valid_reg),
    .pre_grp          (pre_grp_reg),
    .commit_live      (commit_live),
    .charge_grp       (dec_grp_reg),
    .q_dropmode       (q_dropmode),
    .cfg_shared_size  (cfg_shared_size),
    .cfg_prof_min     (cfg_prof_min),
    .evt_q_drop       (evt_q_drop),
    .evt_q_mark       (evt_q_mark),
    .evt_malformed    (evt_malformed),
    .evt_lossless_drop(evt_lossless_drop),
    .evt_copy_drop    (evt_copy_drop),
    .stat_shared_used (stat_shared_used)
);
