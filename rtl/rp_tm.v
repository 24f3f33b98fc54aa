// ============================================================================
// rp_tm.v : Rockport-TM traffic manager top level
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

    // enqueue requests
    input  wire                              s_enq_valid,
    output wire                              s_enq_ready,
    input  wire [             `RP_LEN_W-1:0] s_enq_length,
    input  wire [     $clog2(NUM_PORTS)-1:0] s_enq_port,
    input  wire [            `RP_PRIO_W-1:0] s_enq_prio,
    input  wire [(1<<$clog2(NUM_PORTS))-1:0] s_enq_dest,
    input  wire [        `RP_QUEUE_IN_W-1:0] s_enq_queue,

    // cell grants
    output wire                         m_grant_valid,
    input  wire                         m_grant_ready,
    output wire [$clog2(NUM_CELLS)-1:0] m_grant_cell,
    output wire                         m_grant_first,
    output wire                         m_grant_last,
    output wire                         m_grant_drop,

    // cell dequeue
    output wire                               m_deq_valid,
    input  wire                               m_deq_ready,
    output wire [      $clog2(NUM_CELLS)-1:0] m_deq_cell,
    output wire [      $clog2(NUM_PORTS)-1:0] m_deq_port,
    output wire [$clog2(QUEUES_PER_PORT)-1:0] m_deq_queue,
    output wire                               m_deq_first,
    output wire                               m_deq_last,
    output wire [            `RP_BYTES_W-1:0] m_deq_bytes,
    output wire                               m_deq_mark,

    // credits and flow control
    input  wire [             NUM_PORTS-1:0] credit_return,
    input  wire [NUM_PORTS*`RP_NUM_PRIO-1:0] pause_rx,
    output wire [NUM_PORTS*`RP_NUM_PRIO-1:0] xoff_tx,
    output wire                              stat_sched_eval,

    // register bus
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

  // The shared width header defines more than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "rp_tm_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Configuration and events
  // ==========================================================================
  wire [              `RP_NUM_PRIO-1:0] cfg_lossless_mask;
  wire [QUEUES_PER_PORT*`RP_PRIO_W-1:0] cfg_prio_map;
  wire [                     CNT_W-1:0] cfg_shared_size;
  wire [    `RP_NUM_PROFILES*CNT_W-1:0] cfg_prof_min;
  wire [    `RP_NUM_PROFILES*CNT_W-1:0] cfg_prof_hdrm;
  wire [    `RP_NUM_PROFILES*CNT_W-1:0] cfg_prof_xoff;
  wire [    `RP_NUM_PROFILES*CNT_W-1:0] cfg_prof_xon;
  wire [         NUM_PG*`RP_PROF_W-1:0] cfg_pg_prof;
  wire [    NUM_QUEUES*`RP_ALPHA_W-1:0] cfg_q_alpha;
  wire [          NUM_QUEUES*CNT_W-1:0] cfg_q_mark;
  wire [                COPY_CNT_W-1:0] cfg_copy_reserve;
  wire [                COPY_CNT_W-1:0] cfg_copy_xoff;
  wire [                COPY_CNT_W-1:0] cfg_copy_xon;
  wire [      `RP_CAL_SLOTS*PORT_W-1:0] cfg_cal_port;
  wire [                   `RP_CAL_W:0] cfg_cal_len;
  wire                                  cfg_cal_load;
  wire [  NUM_QUEUES*`RP_QUANTUM_W-1:0] cfg_q_quantum;
  wire [  NUM_GROUPS*`RP_QUANTUM_W-1:0] cfg_g_quantum;
  wire [                 NUM_PORTS-1:0] cfg_apply;
  wire                                  cfg_wd_enable;
  wire [             `RP_WD_TIME_W-1:0] cfg_wd_detect;
  wire [             `RP_WD_TIME_W-1:0] cfg_wd_restore;
  wire [             `RP_WD_BASE_W-1:0] cfg_wd_timebase;

  wire [                NUM_QUEUES-1:0] evt_q_drop;
  wire [                NUM_QUEUES-1:0] evt_q_flush_drop;
  wire [                NUM_QUEUES-1:0] evt_q_mark;
  wire                                  evt_malformed;
  wire                                  evt_lossless_drop;
  wire                                  evt_copy_drop;
  wire [                NUM_QUEUES-1:0] evt_q_storm;
  wire [                NUM_QUEUES-1:0] evt_q_restore;
  wire [                 NUM_PORTS-1:0] evt_credit_overflow;
  wire [                     CNT_W-1:0] stat_shared_used;
  wire [                     CNT_W-1:0] stat_free_cells;

  // ==========================================================================
  // Enqueue path channels
  // ==========================================================================
  wire                                  s_enq_ready_int;

  wire                                  dec_valid;
  wire                                  dec_ready;
  wire                                  dec_drop;
  wire [               `RP_NCELL_W-1:0] dec_ncells;
  wire [                 `RP_LEN_W-1:0] dec_len;
  wire [                    PORT_W-1:0] dec_port;
  wire [                  `RP_PG_W-1:0] dec_pg;
  wire [                 NUM_PORTS-1:0] dec_dest;
  wire [                 NUM_PORTS-1:0] dec_mark;
  wire [                     QID_W-1:0] dec_queue;

  wire                                  m_grant_valid_int;

  wire                                  pkt_valid;
  wire                                  pkt_ready;
  wire [                    CELL_W-1:0] pkt_id;
  wire [                    CELL_W-1:0] pkt_last;
  wire [                 `RP_LEN_W-1:0] pkt_len;
  wire [                    PORT_W-1:0] pkt_port;
  wire [                  `RP_PG_W-1:0] pkt_pg;
  wire [                 NUM_PORTS-1:0] pkt_dest;
  wire [                 NUM_PORTS-1:0] pkt_mark;
  wire [                     QID_W-1:0] pkt_queue;

  wire                                  app_valid;
  wire                                  app_ready;
  wire [                      GQ_W-1:0] app_queue;
  wire [                      QD_W-1:0] app_qd;
  wire [                      ID_W-1:0] app_tail;

  wire                                  dsc_valid;
  wire                                  dsc_ready;
  wire [                    CELL_W-1:0] dsc_id;
  wire [                  REFCNT_W-1:0] dsc_count;
  wire [                 `RP_LEN_W-1:0] dsc_len;
  wire [                    PORT_W-1:0] dsc_port;
  wire [                  `RP_PG_W-1:0] dsc_pg;

  wire                                  ltw_valid;
  wire                                  ltw_ready;
  wire [                    CELL_W-1:0] ltw_cell;
  wire [                      QD_W-1:0] ltw_qd;

  wire                                  ctw_valid;
  wire                                  ctw_ready;
  wire [                    COPY_W-1:0] ctw_copy;
  wire [                      QD_W-1:0] ctw_qd;

  // ==========================================================================
  // Dequeue path channels
  // ==========================================================================
  wire                                  pick_valid;
  wire [                      GQ_W-1:0] pick_queue;

  wire                                  ps_valid;
  wire [                      GQ_W-1:0] ps_queue;
  wire [                      QD_W-1:0] ps_qd;
  wire                                  ps_need_succ;

  wire                                  ha_valid;
  wire [                      GQ_W-1:0] ha_queue;
  wire [                      QD_W-1:0] ha_qd;

  wire                                  lpf_valid;
  wire                                  lpf_ready;
  wire [                    CELL_W-1:0] lpf_cell;
  wire                                  lpf_rsp_valid;
  wire [                    LINK_W-1:0] lpf_rsp_data;

  wire                                  cpf_valid;
  wire                                  cpf_ready;
  wire [                    COPY_W-1:0] cpf_copy;
  wire                                  cpf_rsp_valid;
  wire [                      QD_W-1:0] cpf_rsp_qd;

  wire                                  lrd_valid;
  wire                                  lrd_ready;
  wire [                    CELL_W-1:0] lrd_cell;
  wire                                  lrd_rsp_valid;
  wire [                    LINK_W-1:0] lrd_rsp_data;

  wire                                  crd_valid;
  wire                                  crd_ready;
  wire [                    COPY_W-1:0] crd_copy;
  wire                                  crd_rsp_valid;
  wire [                    CELL_W-1:0] crd_rsp_id;
  wire [                      QD_W-1:0] crd_rsp_qd;

  wire                                  cfree_valid;
  wire [                    CELL_W-1:0] cfree_cell;

  wire                                  cpfree_valid;
  wire [                    COPY_W-1:0] cpfree_copy;

  wire                                  rdec_valid;
  wire                                  rdec_ready;
  wire [                    CELL_W-1:0] rdec_id;

  wire                                  m_deq_valid_int;

  // ==========================================================================
  // Releases, flush and status
  // ==========================================================================
  wire                                  ird_valid;
  wire [                    PORT_W-1:0] ird_port;
  wire [                  `RP_PG_W-1:0] ird_pg;
  wire [               `RP_NCELL_W-1:0] ird_cells;

  wire                                  irw_valid;
  wire [                    PORT_W-1:0] irw_port;
  wire [                  `RP_PG_W-1:0] irw_pg;
  wire [               `RP_NCELL_W-1:0] irw_cells;

  wire                                  erp_valid;
  wire [                      GQ_W-1:0] erp_queue;
  wire [               `RP_NCELL_W-1:0] erp_cells;

  wire                                  erf_valid;
  wire [                      GQ_W-1:0] erf_queue;
  wire [                     CNT_W-1:0] erf_cells;

  wire [                           1:0] cprel_count;

  wire                                  det_valid;
  wire                                  det_ready;
  wire [                      QD_W-1:0] det_qd;
  wire [                     CNT_W-1:0] det_count;

  wire                                  wcr_valid;
  wire                                  wcr_ready;
  wire [                    COPY_W-1:0] wcr_copy;
  wire                                  wcr_rsp_valid;
  wire [                    CELL_W-1:0] wcr_rsp_id;
  wire [                      QD_W-1:0] wcr_rsp_qd;

  wire                                  wcfree_valid;
  wire [                    COPY_W-1:0] wcfree_copy;

  wire [                NUM_QUEUES-1:0] q_head_valid;
  wire [                NUM_QUEUES-1:0] q_nonempty;
  wire [                NUM_QUEUES-1:0] q_inflight;
  wire [      NUM_QUEUES*`RP_LEN_W-1:0] q_head_len;
  wire [                NUM_QUEUES-1:0] q_flush_pending;
  wire [                NUM_QUEUES-1:0] q_paused;
  wire [                NUM_QUEUES-1:0] q_dropmode;
  wire [                 NUM_PORTS-1:0] port_ctx_one;
  wire [                 NUM_PORTS-1:0] port_ctx_two;
  wire [                 NUM_PORTS-1:0] port_credit;
  wire [                    NUM_PG-1:0] xoff_level;
  wire [                    NUM_PG-1:0] xoff_block;
  wire                                  stat_sched_eval_int;
  wire                                  s_apb_pready_int;

  // ==========================================================================
  // Reset gating of the handshake outputs
  // ==========================================================================
  // Outputs are forced idle while rst_n is low, including the first reset
  // cycle before any register has been cleared.
  assign s_enq_ready     = s_enq_ready_int & rst_n;
  assign m_grant_valid   = m_grant_valid_int & rst_n;
  assign m_deq_valid     = m_deq_valid_int & rst_n;
  assign xoff_tx         = (xoff_level & ~xoff_block) & {NUM_PG{rst_n}};
  assign stat_sched_eval = stat_sched_eval_int & rst_n;
  assign s_apb_pready    = s_apb_pready_int & rst_n;

  // ==========================================================================
  // Admission
  // ==========================================================================
  rp_admit #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_admit (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_enq_valid      (s_enq_valid),
      .s_enq_ready      (s_enq_ready_int),
      .s_enq_length     (s_enq_length),
      .s_enq_port       (s_enq_port),
      .s_enq_prio       (s_enq_prio),
      .s_enq_dest       (s_enq_dest),
      .s_enq_queue      (s_enq_queue),
      .m_dec_valid      (dec_valid),
      .m_dec_ready      (dec_ready),
      .m_dec_drop       (dec_drop),
      .m_dec_ncells     (dec_ncells),
      .m_dec_len        (dec_len),
      .m_dec_port       (dec_port),
      .m_dec_pg         (dec_pg),
      .m_dec_dest       (dec_dest),
      .m_dec_mark       (dec_mark),
      .m_dec_queue      (dec_queue),
      .ird_valid        (ird_valid),
      .ird_port         (ird_port),
      .ird_pg           (ird_pg),
      .ird_cells        (ird_cells),
      .irw_valid        (irw_valid),
      .irw_port         (irw_port),
      .irw_pg           (irw_pg),
      .irw_cells        (irw_cells),
      .erp_valid        (erp_valid),
      .erp_queue        (erp_queue),
      .erp_cells        (erp_cells),
      .erf_valid        (erf_valid),
      .erf_queue        (erf_queue),
      .erf_cells        (erf_cells),
      .cprel_count      (cprel_count),
      .q_dropmode       (q_dropmode),
      .xoff_level       (xoff_level),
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
      .evt_q_drop       (evt_q_drop),
      .evt_q_mark       (evt_q_mark),
      .evt_malformed    (evt_malformed),
      .evt_lossless_drop(evt_lossless_drop),
      .evt_copy_drop    (evt_copy_drop),
      .stat_shared_used (stat_shared_used)
  );

  // ==========================================================================
  // Buffer manager
  // ==========================================================================
  rp_bufmgr #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_bufmgr (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_dec_valid    (dec_valid),
      .s_dec_ready    (dec_ready),
      .s_dec_drop     (dec_drop),
      .s_dec_ncells   (dec_ncells),
      .s_dec_len      (dec_len),
      .s_dec_port     (dec_port),
      .s_dec_pg       (dec_pg),
      .s_dec_dest     (dec_dest),
      .s_dec_mark     (dec_mark),
      .s_dec_queue    (dec_queue),
      .m_grant_valid  (m_grant_valid_int),
      .m_grant_ready  (m_grant_ready),
      .m_grant_cell   (m_grant_cell),
      .m_grant_first  (m_grant_first),
      .m_grant_last   (m_grant_last),
      .m_grant_drop   (m_grant_drop),
      .m_pkt_valid    (pkt_valid),
      .m_pkt_ready    (pkt_ready),
      .m_pkt_id       (pkt_id),
      .m_pkt_last     (pkt_last),
      .m_pkt_len      (pkt_len),
      .m_pkt_port     (pkt_port),
      .m_pkt_pg       (pkt_pg),
      .m_pkt_dest     (pkt_dest),
      .m_pkt_mark     (pkt_mark),
      .m_pkt_queue    (pkt_queue),
      .s_dsc_valid    (dsc_valid),
      .s_dsc_ready    (dsc_ready),
      .s_dsc_id       (dsc_id),
      .s_dsc_count    (dsc_count),
      .s_dsc_len      (dsc_len),
      .s_dsc_port     (dsc_port),
      .s_dsc_pg       (dsc_pg),
      .s_ltw_valid    (ltw_valid),
      .s_ltw_ready    (ltw_ready),
      .s_ltw_cell     (ltw_cell),
      .s_ltw_qd       (ltw_qd),
      .s_lpf_valid    (lpf_valid),
      .s_lpf_ready    (lpf_ready),
      .s_lpf_cell     (lpf_cell),
      .s_lpf_rsp_valid(lpf_rsp_valid),
      .s_lpf_rsp_data (lpf_rsp_data),
      .s_lrd_valid    (lrd_valid),
      .s_lrd_ready    (lrd_ready),
      .s_lrd_cell     (lrd_cell),
      .s_lrd_rsp_valid(lrd_rsp_valid),
      .s_lrd_rsp_data (lrd_rsp_data),
      .cfree_valid    (cfree_valid),
      .cfree_cell     (cfree_cell),
      .s_rdec_valid   (rdec_valid),
      .s_rdec_ready   (rdec_ready),
      .s_rdec_id      (rdec_id),
      .s_det_valid    (det_valid),
      .s_det_ready    (det_ready),
      .s_det_qd       (det_qd),
      .s_det_count    (det_count),
      .m_wcr_valid    (wcr_valid),
      .m_wcr_ready    (wcr_ready),
      .m_wcr_copy     (wcr_copy),
      .m_wcr_rsp_valid(wcr_rsp_valid),
      .m_wcr_rsp_id   (wcr_rsp_id),
      .m_wcr_rsp_qd   (wcr_rsp_qd),
      .wcfree_valid   (wcfree_valid),
      .wcfree_copy    (wcfree_copy),
      .irw_valid      (irw_valid),
      .irw_port       (irw_port),
      .irw_pg         (irw_pg),
      .irw_cells      (irw_cells),
      .stat_free_cells(stat_free_cells)
  );

  // ==========================================================================
  // Multicast copies
  // ==========================================================================
  rp_mcast #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_mcast (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_pkt_valid    (pkt_valid),
      .s_pkt_ready    (pkt_ready),
      .s_pkt_id       (pkt_id),
      .s_pkt_last     (pkt_last),
      .s_pkt_len      (pkt_len),
      .s_pkt_port     (pkt_port),
      .s_pkt_pg       (pkt_pg),
      .s_pkt_dest     (pkt_dest),
      .s_pkt_mark     (pkt_mark),
      .s_pkt_queue    (pkt_queue),
      .m_app_valid    (app_valid),
      .m_app_ready    (app_ready),
      .m_app_queue    (app_queue),
      .m_app_qd       (app_qd),
      .m_app_tail     (app_tail),
      .m_dsc_valid    (dsc_valid),
      .m_dsc_ready    (dsc_ready),
      .m_dsc_id       (dsc_id),
      .m_dsc_count    (dsc_count),
      .m_dsc_len      (dsc_len),
      .m_dsc_port     (dsc_port),
      .m_dsc_pg       (dsc_pg),
      .s_ctw_valid    (ctw_valid),
      .s_ctw_ready    (ctw_ready),
      .s_ctw_copy     (ctw_copy),
      .s_ctw_qd       (ctw_qd),
      .s_cpf_valid    (cpf_valid),
      .s_cpf_ready    (cpf_ready),
      .s_cpf_copy     (cpf_copy),
      .s_cpf_rsp_valid(cpf_rsp_valid),
      .s_cpf_rsp_qd   (cpf_rsp_qd),
      .s_crd_valid    (crd_valid),
      .s_crd_ready    (crd_ready),
      .s_crd_copy     (crd_copy),
      .s_crd_rsp_valid(crd_rsp_valid),
      .s_crd_rsp_id   (crd_rsp_id),
      .s_crd_rsp_qd   (crd_rsp_qd),
      .cpfree_valid   (cpfree_valid),
      .cpfree_copy    (cpfree_copy),
      .s_wcr_valid    (wcr_valid),
      .s_wcr_ready    (wcr_ready),
      .s_wcr_copy     (wcr_copy),
      .s_wcr_rsp_valid(wcr_rsp_valid),
      .s_wcr_rsp_id   (wcr_rsp_id),
      .s_wcr_rsp_qd   (wcr_rsp_qd),
      .wcfree_valid   (wcfree_valid),
      .wcfree_copy    (wcfree_copy),
      .cprel_count    (cprel_count)
  );

  // ==========================================================================
  // Queue manager
  // ==========================================================================
  rp_qmgr #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_qmgr (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_app_valid     (app_valid),
      .s_app_ready     (app_ready),
      .s_app_queue     (app_queue),
      .s_app_qd        (app_qd),
      .s_app_tail      (app_tail),
      .m_ltw_valid     (ltw_valid),
      .m_ltw_ready     (ltw_ready),
      .m_ltw_cell      (ltw_cell),
      .m_ltw_qd        (ltw_qd),
      .m_ctw_valid     (ctw_valid),
      .m_ctw_ready     (ctw_ready),
      .m_ctw_copy      (ctw_copy),
      .m_ctw_qd        (ctw_qd),
      .m_lpf_valid     (lpf_valid),
      .m_lpf_ready     (lpf_ready),
      .m_lpf_cell      (lpf_cell),
      .m_lpf_rsp_valid (lpf_rsp_valid),
      .m_lpf_rsp_data  (lpf_rsp_data),
      .m_cpf_valid     (cpf_valid),
      .m_cpf_ready     (cpf_ready),
      .m_cpf_copy      (cpf_copy),
      .m_cpf_rsp_valid (cpf_rsp_valid),
      .m_cpf_rsp_qd    (cpf_rsp_qd),
      .pick_valid      (pick_valid),
      .pick_queue      (pick_queue),
      .ps_valid        (ps_valid),
      .ps_queue        (ps_queue),
      .ps_qd           (ps_qd),
      .ps_need_succ    (ps_need_succ),
      .ha_valid        (ha_valid),
      .ha_queue        (ha_queue),
      .ha_qd           (ha_qd),
      .erp_valid       (erp_valid),
      .erp_queue       (erp_queue),
      .erp_cells       (erp_cells),
      .erf_valid       (erf_valid),
      .erf_queue       (erf_queue),
      .erf_cells       (erf_cells),
      .m_det_valid     (det_valid),
      .m_det_ready     (det_ready),
      .m_det_qd        (det_qd),
      .m_det_count     (det_count),
      .q_dropmode      (q_dropmode),
      .q_head_valid    (q_head_valid),
      .q_nonempty      (q_nonempty),
      .q_inflight      (q_inflight),
      .q_head_len      (q_head_len),
      .q_flush_pending (q_flush_pending),
      .evt_q_flush_drop(evt_q_flush_drop)
  );

  // ==========================================================================
  // Dequeue
  // ==========================================================================
  rp_deq #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_deq (
      .clk                (clk),
      .rst_n              (rst_n),
      .ps_valid           (ps_valid),
      .ps_queue           (ps_queue),
      .ps_qd              (ps_qd),
      .ps_need_succ       (ps_need_succ),
      .ha_valid           (ha_valid),
      .ha_queue           (ha_queue),
      .ha_qd              (ha_qd),
      .m_lrd_valid        (lrd_valid),
      .m_lrd_ready        (lrd_ready),
      .m_lrd_cell         (lrd_cell),
      .m_lrd_rsp_valid    (lrd_rsp_valid),
      .m_lrd_rsp_data     (lrd_rsp_data),
      .m_crd_valid        (crd_valid),
      .m_crd_ready        (crd_ready),
      .m_crd_copy         (crd_copy),
      .m_crd_rsp_valid    (crd_rsp_valid),
      .m_crd_rsp_id       (crd_rsp_id),
      .m_crd_rsp_qd       (crd_rsp_qd),
      .cfree_valid        (cfree_valid),
      .cfree_cell         (cfree_cell),
      .cpfree_valid       (cpfree_valid),
      .cpfree_copy        (cpfree_copy),
      .m_rdec_valid       (rdec_valid),
      .m_rdec_ready       (rdec_ready),
      .m_rdec_id          (rdec_id),
      .ird_valid          (ird_valid),
      .ird_port           (ird_port),
      .ird_pg             (ird_pg),
      .ird_cells          (ird_cells),
      .m_deq_valid        (m_deq_valid_int),
      .m_deq_ready        (m_deq_ready),
      .m_deq_cell         (m_deq_cell),
      .m_deq_port         (m_deq_port),
      .m_deq_queue        (m_deq_queue),
      .m_deq_first        (m_deq_first),
      .m_deq_last         (m_deq_last),
      .m_deq_bytes        (m_deq_bytes),
      .m_deq_mark         (m_deq_mark),
      .credit_return      (credit_return),
      .port_ctx_one       (port_ctx_one),
      .port_ctx_two       (port_ctx_two),
      .port_credit        (port_credit),
      .evt_credit_overflow(evt_credit_overflow)
  );

  // ==========================================================================
  // Scheduler
  // ==========================================================================
  rp_sched #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .q_head_valid   (q_head_valid),
      .q_nonempty     (q_nonempty),
      .q_inflight     (q_inflight),
      .q_head_len     (q_head_len),
      .port_ctx_one   (port_ctx_one),
      .port_ctx_two   (port_ctx_two),
      .port_credit    (port_credit),
      .q_paused       (q_paused),
      .q_dropmode     (q_dropmode),
      .pick_valid     (pick_valid),
      .pick_queue     (pick_queue),
      .stat_sched_eval(stat_sched_eval_int),
      .cfg_cal_port   (cfg_cal_port),
      .cfg_cal_len    (cfg_cal_len),
      .cfg_cal_load   (cfg_cal_load),
      .cfg_q_quantum  (cfg_q_quantum),
      .cfg_g_quantum  (cfg_g_quantum),
      .cfg_apply      (cfg_apply)
  );

  // ==========================================================================
  // Pause-storm watchdog
  // ==========================================================================
  rp_pfcwd #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES)
  ) u_pfcwd (
      .clk              (clk),
      .rst_n            (rst_n),
      .pause_rx         (pause_rx),
      .pick_valid       (pick_valid),
      .pick_queue       (pick_queue),
      .q_nonempty       (q_nonempty),
      .q_flush_pending  (q_flush_pending),
      .q_paused         (q_paused),
      .q_dropmode       (q_dropmode),
      .xoff_block       (xoff_block),
      .cfg_lossless_mask(cfg_lossless_mask),
      .cfg_prio_map     (cfg_prio_map),
      .cfg_wd_enable    (cfg_wd_enable),
      .cfg_wd_detect    (cfg_wd_detect),
      .cfg_wd_restore   (cfg_wd_restore),
      .cfg_wd_timebase  (cfg_wd_timebase),
      .evt_q_storm      (evt_q_storm),
      .evt_q_restore    (evt_q_restore)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================
  rp_csr #(
      .NUM_PORTS      (NUM_PORTS),
      .QUEUES_PER_PORT(QUEUES_PER_PORT),
      .CLASS_GROUPS   (CLASS_GROUPS),
      .NUM_CELLS      (NUM_CELLS),
      .COPY_ENTRIES   (COPY_ENTRIES),
      .BUILD          (BUILD)
  ) u_csr (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pprot        (s_apb_pprot),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready_int),
      .s_apb_pslverr      (s_apb_pslverr),
      .cfg_lossless_mask  (cfg_lossless_mask),
      .cfg_prio_map       (cfg_prio_map),
      .cfg_shared_size    (cfg_shared_size),
      .cfg_prof_min       (cfg_prof_min),
      .cfg_prof_hdrm      (cfg_prof_hdrm),
      .cfg_prof_xoff      (cfg_prof_xoff),
      .cfg_prof_xon       (cfg_prof_xon),
      .cfg_pg_prof        (cfg_pg_prof),
      .cfg_q_alpha        (cfg_q_alpha),
      .cfg_q_mark         (cfg_q_mark),
      .cfg_copy_reserve   (cfg_copy_reserve),
      .cfg_copy_xoff      (cfg_copy_xoff),
      .cfg_copy_xon       (cfg_copy_xon),
      .cfg_cal_port       (cfg_cal_port),
      .cfg_cal_len        (cfg_cal_len),
      .cfg_cal_load       (cfg_cal_load),
      .cfg_q_quantum      (cfg_q_quantum),
      .cfg_g_quantum      (cfg_g_quantum),
      .cfg_apply          (cfg_apply),
      .cfg_wd_enable      (cfg_wd_enable),
      .cfg_wd_detect      (cfg_wd_detect),
      .cfg_wd_restore     (cfg_wd_restore),
      .cfg_wd_timebase    (cfg_wd_timebase),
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

endmodule
