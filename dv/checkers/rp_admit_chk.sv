// ============================================================================
// rp_admit_chk.sv : admission unit assertions
// ============================================================================
`include "rp_tm_defs.vh"

module rp_admit_chk #(
    parameter NUM_PORTS       = 18,
    parameter QUEUES_PER_PORT = 8,
    parameter CLASS_GROUPS    = 4,
    parameter NUM_CELLS       = 16384,
    parameter COPY_ENTRIES    = 4096
) (
    input logic                                                       clk,
    input logic                                                       rst_n,
    input logic                                                       s_enq_valid,
    input logic                                                       s_enq_ready,
    input logic [                                      `RP_LEN_W-1:0] s_enq_length,
    input logic [                              $clog2(NUM_PORTS)-1:0] s_enq_port,
    input logic [                                     `RP_PRIO_W-1:0] s_enq_prio,
    input logic [                         (1<<$clog2(NUM_PORTS))-1:0] s_enq_dest,
    input logic [                                 `RP_QUEUE_IN_W-1:0] s_enq_queue,
    input logic                                                       m_dec_valid,
    input logic                                                       m_dec_ready,
    input logic                                                       m_dec_drop,
    input logic [                                    `RP_NCELL_W-1:0] m_dec_ncells,
    input logic [                                      `RP_LEN_W-1:0] m_dec_len,
    input logic [                              $clog2(NUM_PORTS)-1:0] m_dec_port,
    input logic [                                       `RP_PG_W-1:0] m_dec_pg,
    input logic [                                      NUM_PORTS-1:0] m_dec_dest,
    input logic [                                      NUM_PORTS-1:0] m_dec_mark,
    input logic [                        $clog2(QUEUES_PER_PORT)-1:0] m_dec_queue,
    input logic                                                       ird_valid,
    input logic [                              $clog2(NUM_PORTS)-1:0] ird_port,
    input logic [                                       `RP_PG_W-1:0] ird_pg,
    input logic [                                    `RP_NCELL_W-1:0] ird_cells,
    input logic                                                       irw_valid,
    input logic [                              $clog2(NUM_PORTS)-1:0] irw_port,
    input logic [                                       `RP_PG_W-1:0] irw_pg,
    input logic [                                    `RP_NCELL_W-1:0] irw_cells,
    input logic                                                       erp_valid,
    input logic [              $clog2(NUM_PORTS*QUEUES_PER_PORT)-1:0] erp_queue,
    input logic [                                    `RP_NCELL_W-1:0] erp_cells,
    input logic                                                       erf_valid,
    input logic [              $clog2(NUM_PORTS*QUEUES_PER_PORT)-1:0] erf_queue,
    input logic [                                $clog2(NUM_CELLS):0] erf_cells,
    input logic [                                                1:0] cprel_count,
    input logic [                         NUM_PORTS*`RP_NUM_PRIO-1:0] xoff_level,
    input logic [                                   `RP_NUM_PRIO-1:0] cfg_lossless_mask,
    input logic [   NUM_PORTS*`RP_NUM_PRIO*($clog2(NUM_CELLS)+1)-1:0] min_used_reg,
    input logic [   NUM_PORTS*`RP_NUM_PRIO*($clog2(NUM_CELLS)+1)-1:0] shared_used_reg,
    input logic [   NUM_PORTS*`RP_NUM_PRIO*($clog2(NUM_CELLS)+1)-1:0] hdrm_used_reg,
    input logic [                                $clog2(NUM_CELLS):0] shared_total_reg,
    input logic [                                      `RP_NCELL_W:0] shared_pend_reg,
    input logic [NUM_PORTS*QUEUES_PER_PORT*($clog2(NUM_CELLS)+1)-1:0] qused_reg,
    input logic [                             $clog2(COPY_ENTRIES):0] copies_used_reg
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SUM_W = CNT_W + 10;
  localparam FIFO_N = 8;
  localparam FIFO_W = $clog2(FIFO_N);

  // ==========================================================================
  // Request handshake
  // ==========================================================================
  a_enq_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_enq_valid && !s_enq_ready |=> s_enq_valid)
  else $error("rp_admit: s_enq_valid dropped before ready");

  a_enq_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_enq_valid && !s_enq_ready |=> $stable(
      s_enq_length
  ) && $stable(
      s_enq_port
  ) && $stable(
      s_enq_prio
  ) && $stable(
      s_enq_dest
  ) && $stable(
      s_enq_queue
  ))
  else $error("rp_admit: s_enq payload changed before ready");

  // ==========================================================================
  // Decision handshake
  // ==========================================================================
  a_dec_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_dec_valid && !m_dec_ready |=> m_dec_valid)
  else $error("rp_admit: m_dec_valid dropped before ready");

  a_dec_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_dec_valid && !m_dec_ready |=> $stable(
      m_dec_drop
  ) && $stable(
      m_dec_ncells
  ) && $stable(
      m_dec_len
  ) && $stable(
      m_dec_port
  ) && $stable(
      m_dec_pg
  ) && $stable(
      m_dec_dest
  ) && $stable(
      m_dec_mark
  ) && $stable(
      m_dec_queue
  ))
  else $error("rp_admit: m_dec payload changed before ready");

  a_drop_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dec_valid && m_dec_drop |-> m_dec_dest == '0 && m_dec_mark == '0)
  else $error("rp_admit: dropped decision with destinations");

  a_admit_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dec_valid && !m_dec_drop |-> m_dec_dest != '0)
  else $error("rp_admit: admitted decision without destinations");

  a_mark_subset :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dec_valid |-> (m_dec_mark & ~m_dec_dest) == '0)
  else $error("rp_admit: mark outside the admitted destinations");

  // ==========================================================================
  // Requests in flight
  // ==========================================================================
  // One decision per request, in request order
  logic [NUM_PORTS-1:0] req_dest [FIFO_N];
  logic [`RP_LEN_W-1:0] req_len  [FIFO_N];
  logic [ FIFO_W-1:0]   wr_ptr;
  logic [ FIFO_W-1:0]   rd_ptr;
  logic [   FIFO_W:0]   in_flight;

  wire enq_fire = s_enq_valid && s_enq_ready;
  wire dec_fire = m_dec_valid && m_dec_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      in_flight <= '0;
    end else begin
      if (enq_fire) begin
        req_dest[wr_ptr] <= s_enq_dest[NUM_PORTS-1:0];
        req_len[wr_ptr]  <= s_enq_length;
        wr_ptr           <= wr_ptr + 1'b1;
      end
      if (dec_fire) rd_ptr <= rd_ptr + 1'b1;
      in_flight <= in_flight + (FIFO_W + 1)'(enq_fire) - (FIFO_W + 1)'(dec_fire);
    end
  end

  a_no_orphan :
  assert property (@(posedge clk) disable iff (!rst_n) m_dec_valid |-> in_flight != '0)
  else $error("rp_admit: decision without a request");

  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight < FIFO_N)
  else $error("rp_admit: more requests in flight than the pipeline holds");

  a_dest_subset :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_fire |-> (m_dec_dest & ~req_dest[rd_ptr]) == '0)
  else $error("rp_admit: destination outside the request bitmap");

  a_len_echo :
  assert property (@(posedge clk) disable iff (!rst_n) dec_fire |-> m_dec_len == req_len[rd_ptr])
  else $error("rp_admit: decision out of request order");

  // ==========================================================================
  // Shared pool
  // ==========================================================================
  logic [SUM_W-1:0] shared_sum;

  always_comb begin
    shared_sum = '0;
    for (int g = 0; g < NUM_PG; g++)
    shared_sum = shared_sum + SUM_W'(shared_used_reg[g*CNT_W+:CNT_W]);
  end

  // Shared cells released in the last cycle leave the total one cycle late.
  a_shared_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      shared_sum + SUM_W'(shared_pend_reg) == SUM_W'(shared_total_reg))
  else
    $error(
        "rp_admit: shared_total %0d less %0d pending differs from the group sum %0d",
        shared_total_reg,
        shared_pend_reg,
        shared_sum
    );

  // ==========================================================================
  // Counter range
  // ==========================================================================
  // A release never exceeds what it releases from, and a count never falls
  // below its previous value less its release, so a wrap either way is caught.
  logic first_cycle;

  always_ff @(posedge clk) first_cycle <= !rst_n;

  for (genvar g = 0; g < NUM_PG; g++) begin : g_grp
    wire [SUM_W-1:0] used = SUM_W'(min_used_reg[g*CNT_W+:CNT_W]) +
                            SUM_W'(shared_used_reg[g*CNT_W+:CNT_W]) +
                            SUM_W'(hdrm_used_reg[g*CNT_W+:CNT_W]);
    wire [SUM_W-1:0] rel = ((ird_valid && {ird_port, ird_pg} == PGI_W'(g)) ?
                            SUM_W'(ird_cells) : '0) +
                           ((irw_valid && {irw_port, irw_pg} == PGI_W'(g)) ?
                            SUM_W'(irw_cells) : '0);

    logic [SUM_W-1:0] floor_used;

    always_ff @(posedge clk) floor_used <= (rel <= used) ? used - rel : '0;

    a_grp_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) rel <= used)
    else $error("rp_admit: group %0d releases %0d of %0d cells", g, rel, used);

    a_grp_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) !first_cycle |-> used >= floor_used)
    else $error("rp_admit: group %0d count wrapped to %0d", g, used);

    a_xoff_lossless :
    assert property (@(posedge clk) disable iff (!rst_n) xoff_level[g] |-> $past(
        cfg_lossless_mask[g%`RP_NUM_PRIO]
    ))
    else $error("rp_admit: XOFF on lossy group %0d", g);

    a_xoff_headroom :
    assert property (@(posedge clk) disable iff (!rst_n)
        cfg_lossless_mask[g%`RP_NUM_PRIO] && hdrm_used_reg[g*CNT_W+:CNT_W] != '0 |=> xoff_level[g])
    else $error("rp_admit: group %0d holds headroom without XOFF", g);
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    wire [SUM_W-1:0] used = SUM_W'(qused_reg[q*CNT_W+:CNT_W]);
    wire [SUM_W-1:0] rel = ((erp_valid && erp_queue == GQ_W'(q)) ? SUM_W'(erp_cells) : '0) +
                           ((erf_valid && erf_queue == GQ_W'(q)) ? SUM_W'(erf_cells) : '0);

    logic [SUM_W-1:0] floor_used;

    always_ff @(posedge clk) floor_used <= (rel <= used) ? used - rel : '0;

    a_q_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) rel <= used)
    else $error("rp_admit: queue %0d releases %0d of %0d cells", q, rel, used);

    a_q_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) !first_cycle |-> used >= floor_used)
    else $error("rp_admit: queue %0d count wrapped to %0d", q, used);
  end

  a_copies_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) COPY_CNT_W'(cprel_count) <= copies_used_reg)
  else $error("rp_admit: copy release below zero");

  a_copies_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(copies_used_reg) <= COPY_ENTRIES)
  else $error("rp_admit: %0d copies in use", copies_used_reg);

endmodule

bind rp_admit rp_admit_chk #(
    .NUM_PORTS      (NUM_PORTS),
    .QUEUES_PER_PORT(QUEUES_PER_PORT),
    .CLASS_GROUPS   (CLASS_GROUPS),
    .NUM_CELLS      (NUM_CELLS),
    .COPY_ENTRIES   (COPY_ENTRIES)
) u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_enq_valid      (s_enq_valid),
    .s_enq_ready      (s_enq_ready),
    .s_enq_length     (s_enq_length),
    .s_enq_port       (s_enq_port),
    .s_enq_prio       (s_enq_prio),
    .s_enq_dest       (s_enq_dest),
    .s_enq_queue      (s_enq_queue),
    .m_dec_valid      (m_dec_valid),
    .m_dec_ready      (m_dec_ready),
    .m_dec_drop       (m_dec_drop),
    .m_dec_ncells     (m_dec_ncells),
    .m_dec_len        (m_dec_len),
    .m_dec_port       (m_dec_port),
    .m_dec_pg         (m_dec_pg),
    .m_dec_dest       (m_dec_dest),
    .m_dec_mark       (m_dec_mark),
    .m_dec_queue      (m_dec_queue),
    .ird_valid        (ird_valid_reg),
    .ird_port         (ird_port_reg),
    .ird_pg           (ird_pg_reg),
    .ird_cells        (ird_cells_reg),
    .irw_valid        (irw_valid_reg),
    .irw_port         (irw_port_reg),
    .irw_pg           (irw_pg_reg),
    .irw_cells        (irw_cells_reg),
    .erp_valid        (erp_valid_reg),
    .erp_queue        (erp_queue_reg),
    .erp_cells        (erp_cells_reg),
    .erf_valid        (erf_valid_reg),
    .erf_queue        (erf_queue_reg),
    .erf_cells        (erf_cells_reg),
    .cprel_count      (cprel_count_reg),
    .xoff_level       (xoff_level),
    .cfg_lossless_mask(cfg_lossless_mask),
    .min_used_reg     (min_used_reg),
    .shared_used_reg  (shared_used_reg),
    .hdrm_used_reg    (hdrm_used_reg),
    .shared_total_reg (shared_total_reg),
    .shared_pend_reg  (shared_pend_reg),
    .qused_reg        (qused_reg),
    .copies_used_reg  (copies_used_reg)
);
