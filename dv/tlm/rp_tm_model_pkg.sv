// ============================================================================
// rp_tm_model_pkg.sv : transaction-level reference model of the block
// ============================================================================

// Counts and times mix int and longint, and widen exactly as written.
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

package rp_tm_model_pkg;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int CELL_BYTES = 256;
  localparam int MAX_LEN = 9216;
  localparam int MAX_CELLS = 36;
  localparam int NUM_PRIO = 8;
  localparam int NUM_PROFILES = 4;
  localparam int CREDITS = 16;
  localparam int QUANTUM_MAX = (1 << 17) - 1;

  // Slack around the points where the model can see a release. A release seen
  // at m_deq in cycle t reaches the counters within this many cycles, and a
  // pick lies at most this far ahead of the state it was decided on.
  localparam longint REL_SLACK = 8;
  localparam longint PICK_SLACK = 16;

  // The release walker frees multicast packets and flushed entries in the
  // background. It gets a link read at least once in 8 cycles while it has
  // work, so its releases are scheduled at that rate after a fixed delay. A
  // release still waiting on an undecided copy is held open.
  localparam longint WALK_DELAY = 32;
  localparam longint WALK_CYCLES = 8;
  localparam longint OPEN_RELEASE = 64'sd1 << 40;

  // A storm may catch the first two unstarted entries of its queue already
  // picked. Those that have not left a while after the restore were flushed.
  localparam int MAYBE_PICKED = 2;
  localparam longint DROPMODE_SLACK = 4;
  localparam longint RESTORE_SETTLE = 4000;

  typedef enum int {
    XOFF_LOW,
    XOFF_HIGH,
    XOFF_UNKNOWN
  } xoff_state_e;

  typedef class rp_release;

  // ==========================================================================
  // Packet record
  // ==========================================================================
  class rp_packet;
    int               id;
    int               len;
    int               ncells;
    int               in_port;
    int               prio;
    bit        [31:0] dest;
    int               queue;
    bit               malformed;
    bit               dropped;
    bit               admitted;
    int               dport;
    int               gq;
    int               pg;
    int               mark_exp;
    int               cells         [ $];
    int               cells_out;
    longint           t_enq;
    longint           t_first_grant;
    longint           t_last_grant;
    longint           t_first_deq;
    longint           t_last_deq;
    bit               epoch_ok;
    bit               flush_cand;
    bit               app_due;

    // Multicast: the stored packet holds its copies, each copy its packet.
    // A copy whose admission the model could not decide is a maybe copy
    // until its queue shows whether the block appended it.
    bit        [31:0] dest_must;
    bit        [31:0] dest_may;
    int               dest_mark     [32];
    rp_packet         parent;
    rp_packet         copies        [ $];
    bit               maybe;
    bit               per_cell;
    int               copies_open;
    int               copies_done;
    int               copies_maybe;
    bit               ing_released;
    bit               finished;
    rp_release        ing_rel;

    function new(int id);
      this.id     = id;
      mark_exp    = -1;
      t_first_deq = -1;
      t_last_deq  = -1;
      epoch_ok    = 1;
    endfunction

    function string show();
      if (parent != null)
        return $sformatf(
            "pkt#%0d copy to port %0d len=%0d port=%0d prio=%0d q=%0d%s",
            id,
            dport,
            len,
            in_port,
            prio,
            queue,
            maybe ? " (maybe)" : ""
        );
      return $sformatf(
          "pkt#%0d len=%0d port=%0d prio=%0d dest=%h q=%0d", id, len, in_port, prio, dest, queue
      );
    endfunction
  endclass

  // ==========================================================================
  // Release records
  // ==========================================================================
  class rp_release;
    longint t;
    int     index;
    int     cells;
    function new(longint t, int index, int cells);
      this.t     = t;
      this.index = index;
      this.cells = cells;
    endfunction
  endclass

  // ==========================================================================
  // Model
  // ==========================================================================
  class rp_tm_model;

    // Build
    int                num_ports;
    int                qpp;
    int                class_groups;
    int                num_cells;
    int                build;
    int                num_queues;
    int                qpg;
    int                nc_queue;

    // Configuration as held by the block
    int                cfg_shared_size;
    int                cfg_prof_min      [NUM_PROFILES];
    int                cfg_prof_hdrm     [NUM_PROFILES];
    int                cfg_prof_xoff     [NUM_PROFILES];
    int                cfg_prof_xon      [NUM_PROFILES];
    int                cfg_pg_prof       [          ];
    bit          [7:0] cfg_lossless_mask [          ];
    int                cfg_prio_map      [          ];
    int                cfg_q_alpha       [          ];
    int                cfg_q_mark        [          ];
    int                cfg_q_quantum     [          ];
    int                cfg_g_quantum     [          ];
    bit                q_quantum_known   [          ];
    bit                g_quantum_known   [          ];
    bit                cfg_known;
    int                num_copies;
    int                cfg_copy_reserve;
    int                cfg_copy_xoff;
    int                cfg_copy_xon;
    longint            pause_slack;
    bit                quanta_known;

    // Accounting state
    int                used              [          ];
    int                hdrm_lo           [          ];
    int                hdrm_hi           [          ];
    xoff_state_e       xoff              [          ];
    int                qused             [          ];
    bit                dropmode          [          ];
    longint            storm_t           [          ];
    longint            restore_t         [          ];
    int                flush_cands       [          ];
    longint            n_flushed;
    longint            n_dropmode_drops;
    rp_release         ing_rel           [           $];
    rp_release         egr_rel           [           $];

    // Copy pool and multicast accounting
    int                qmaybe            [          ];
    int                copies_lo;
    int                copies_hi;
    longint            walk_end;
    longint            append_end;
    rp_release         copy_rel          [           $];
    xoff_state_e       copy_xoff         [          ];
    bit                adm_ingress_must;
    bit                adm_ingress_may;
    bit                adm_copy_must;
    int                adm_free_lo;
    int                adm_free_hi;

    // Expected event counters, as bounds
    longint            q_drops_lo        [          ];
    longint            q_drops_hi        [          ];
    longint            q_marks_seen      [          ];
    longint            copy_drops_lo;
    longint            copy_drops_hi;
    longint            lossless_drops_lo;
    longint            lossless_drops_hi;

    // Packet flow
    int                next_id;
    rp_packet          pend              [           $];
    rp_packet          app_wait          [           $];
    bit                app_watch;
    longint            n_app_packets;
    longint            n_app_late;
    rp_packet          granting;
    int                grant_index;
    rp_packet          queues            [           ]  [ $];
    rp_packet          port_cur          [          ];
    rp_packet          port_hist         [           ]  [ $];

    // Buffer model
    bit                ptr_ref           [          ];
    bit                ptr_written       [          ];
    longint            ptr_grant_t       [          ];
    longint            ptr_free_t        [          ];
    int                ptr_pkt           [          ];
    rp_packet          ptr_owner         [          ];
    int                in_use;
    int                in_use_max;

    // Pause history per port and priority
    longint            pause_last_high   [          ];
    bit                pause_now         [          ];

    // Scheduler replay per port
    int                drr_cur_g         [          ];
    int                drr_cur_q         [           ]  [];
    int                drr_gdef_lo       [           ]  [];
    int                drr_gdef_hi       [           ]  [];
    int                drr_qdef_lo       [          ];
    int                drr_qdef_hi       [          ];
    rp_packet          drr_last_pkt      [          ];
    longint            drr_q_last_lo     [          ];
    longint            drr_g_last_lo     [           ]  [];
    longint            drr_bytes_q       [          ];
    longint            drr_bytes_g       [           ]  [];
    longint            drr_bytes_port    [          ];
    longint            fair_worst;
    bit                fair_enable;
    bit                drr_check_enable;
    int                trace_port;

    // Statistics
    int                errors;
    longint            n_enq;
    longint            n_malformed;
    longint            n_drops;
    longint            n_lossless_drops;
    longint            n_admitted;
    longint            n_grant_beats;
    longint            n_deq_cells;
    longint            n_deq_pkts;
    longint            n_in_between;
    longint            n_marks;
    longint            n_multicast;
    longint            n_copies;
    longint            n_maybe;
    longint            n_partial;
    longint            n_min_crossings;
    longint            n_hdrm_exact;
    longint            port_deq_bytes    [          ];
    longint            now;
    int                max_errors_shown;

    function new(int num_ports, int qpp, int class_groups, int num_cells, int build);
      this.num_ports    = num_ports;
      this.qpp          = qpp;
      this.class_groups = class_groups;
      this.num_cells    = num_cells;
      this.build        = build;
      num_queues        = num_ports * qpp;
      qpg               = qpp / class_groups;
      nc_queue          = qpp - 1;
      max_errors_shown  = 20;
      drr_check_enable  = 1;
      trace_port        = -1;

      cfg_pg_prof       = new[num_ports * NUM_PRIO];
      cfg_lossless_mask = new[num_ports];
      cfg_prio_map      = new[qpp];
      cfg_q_alpha       = new[num_queues];
      cfg_q_mark        = new[num_queues];
      cfg_q_quantum     = new[num_queues];
      cfg_g_quantum     = new[num_ports * class_groups];
      q_quantum_known   = new[num_queues];
      g_quantum_known   = new[num_ports * class_groups];

      used              = new[num_ports * NUM_PRIO];
      hdrm_lo           = new[num_ports * NUM_PRIO];
      hdrm_hi           = new[num_ports * NUM_PRIO];
      xoff              = new[num_ports * NUM_PRIO];
      qused             = new[num_queues];
      qmaybe            = new[num_queues];
      copy_xoff         = new[num_ports * NUM_PRIO];
      q_drops_lo        = new[num_queues];
      q_drops_hi        = new[num_queues];
      q_marks_seen      = new[num_queues];
      num_copies        = (build == 2) ? 8 : 4096;
      dropmode          = new[num_queues];
      storm_t           = new[num_queues];
      restore_t         = new[num_queues];
      flush_cands       = new[num_queues];
      queues            = new[num_queues];
      port_cur          = new[num_ports];
      port_hist         = new[num_ports];

      ptr_ref           = new[num_cells];
      ptr_written       = new[num_cells];
      ptr_grant_t       = new[num_cells];
      ptr_free_t        = new[num_cells];
      ptr_pkt           = new[num_cells];
      ptr_owner         = new[num_cells];

      pause_last_high   = new[num_ports * NUM_PRIO];
      pause_now         = new[num_ports * NUM_PRIO];

      drr_cur_g         = new[num_ports];
      drr_cur_q         = new[num_ports];
      drr_gdef_lo       = new[num_ports];
      drr_gdef_hi       = new[num_ports];
      drr_bytes_g       = new[num_ports];
      drr_g_last_lo     = new[num_ports];
      foreach (drr_cur_q[p]) begin
        drr_g_last_lo[p] = new[class_groups];
        drr_cur_q[p] = new[class_groups];
        drr_gdef_lo[p] = new[class_groups];
        drr_gdef_hi[p] = new[class_groups];
        drr_bytes_g[p] = new[class_groups];
      end
      drr_qdef_lo    = new[num_queues];
      drr_qdef_hi    = new[num_queues];
      drr_last_pkt   = new[num_queues];
      drr_q_last_lo  = new[num_queues];
      drr_bytes_q    = new[num_queues];
      drr_bytes_port = new[num_ports];
      port_deq_bytes = new[num_ports];

      reset();
    endfunction

    // ========================================================================
    // Configuration
    // ========================================================================

    // Reset values of the register map
    function void set_reset_config();
      int lossless_groups = 2;
      cfg_known        = 1;
      quanta_known     = 1;
      cfg_copy_reserve = (build == 2) ? 1 : 64;
      cfg_copy_xoff    = (build == 2) ? 2 : 256;
      cfg_copy_xon     = (build == 2) ? 4 : 512;
      if (build == 2) begin
        cfg_shared_size = 16;
        for (int i = 0; i < NUM_PROFILES; i++) begin
          cfg_prof_min[i]  = 0;
          cfg_prof_hdrm[i] = (i == 1) ? 2 : 0;
          cfg_prof_xoff[i] = (i == 1) ? 4 : 0;
          cfg_prof_xon[i]  = (i == 1) ? 2 : 0;
        end
      end else begin
        cfg_shared_size = num_cells - num_ports * NUM_PRIO * 8 - num_ports * lossless_groups * 80;
        for (int i = 0; i < NUM_PROFILES; i++) begin
          cfg_prof_min[i]  = (i < 2) ? 8 : 0;
          cfg_prof_hdrm[i] = (i == 1) ? 80 : 0;
          cfg_prof_xoff[i] = (i == 1) ? 256 : 0;
          cfg_prof_xon[i]  = (i == 1) ? 192 : 0;
        end
      end
      foreach (cfg_pg_prof[g])
      cfg_pg_prof[g] = ((g % NUM_PRIO) == 3 || (g % NUM_PRIO) == 4) ? 1 : 0;
      foreach (cfg_lossless_mask[p]) cfg_lossless_mask[p] = 8'b0001_1000;
      for (int q = 0; q < qpp; q++) cfg_prio_map[q] = q * NUM_PRIO / qpp;
      foreach (cfg_q_alpha[i]) cfg_q_alpha[i] = 5;
      foreach (cfg_q_mark[i]) cfg_q_mark[i] = num_cells;
      foreach (cfg_q_quantum[i]) cfg_q_quantum[i] = MAX_LEN;
      foreach (cfg_g_quantum[i]) cfg_g_quantum[i] = MAX_LEN;

      // A sticky pause bit can outlive pause_rx by two slow watchdog scans
      pause_slack = 2 * 16 * num_queues + 64;
    endfunction

    function int group_of(int q);
      return q / qpg;
    endfunction

    function bit q_lossless(int gq);
      int p = gq / qpp;
      return cfg_lossless_mask[p][cfg_prio_map[gq%qpp]];
    endfunction

    function bit pg_lossless(int pg);
      return cfg_lossless_mask[pg/NUM_PRIO][pg%NUM_PRIO];
    endfunction

    // ========================================================================
    // Reset
    // ========================================================================
    // A reset returns every register, so the configuration too
    function void reset();
      set_reset_config();
      foreach (used[g]) begin
        used[g]    = 0;
        hdrm_lo[g] = 0;
        hdrm_hi[g] = 0;
        xoff[g]    = XOFF_LOW;
        copy_xoff[g] = XOFF_LOW;
      end
      foreach (qused[i]) begin
        qused[i]    = 0;
        qmaybe[i]   = 0;
        q_drops_lo[i] = 0;
        q_drops_hi[i] = 0;
        q_marks_seen[i] = 0;
        dropmode[i] = 0;
        storm_t[i] = -1;
        restore_t[i] = -1;
        flush_cands[i] = 0;
        queues[i].delete();
        drr_qdef_lo[i]   = 0;
        drr_qdef_hi[i]   = 0;
        drr_last_pkt[i]  = null;
        drr_q_last_lo[i] = 0;
        drr_bytes_q[i]   = 0;
      end
      foreach (port_cur[p]) begin
        port_cur[p] = null;
        port_hist[p].delete();
        drr_cur_g[p]      = -1;
        drr_bytes_port[p] = 0;
        port_deq_bytes[p] = 0;
        for (int g = 0; g < class_groups; g++) begin
          drr_cur_q[p][g] = -1;
          drr_gdef_lo[p][g] = 0;
          drr_gdef_hi[p][g] = 0;
          drr_bytes_g[p][g] = 0;
          drr_g_last_lo[p][g] = 0;
        end
      end
      ing_rel.delete();
      egr_rel.delete();
      copy_rel.delete();
      copies_lo         = 0;
      copies_hi         = 0;
      walk_end          = 0;
      append_end        = 0;
      copy_drops_lo     = 0;
      copy_drops_hi     = 0;
      lossless_drops_lo = 0;
      lossless_drops_hi = 0;
      pend.delete();
      app_wait.delete();
      granting    = null;
      grant_index = 0;
      foreach (ptr_ref[i]) begin
        ptr_ref[i]     = 0;
        ptr_written[i] = 0;
        ptr_grant_t[i] = -1;
        ptr_free_t[i]  = -1;
        ptr_pkt[i]     = -1;
        ptr_owner[i]   = null;
      end
      in_use = 0;
      foreach (pause_last_high[i]) begin
        pause_last_high[i] = -1000000;
        pause_now[i]       = 0;
      end
      fair_worst = -64'sd1000000000;
    endfunction

    // ========================================================================
    // Reporting
    // ========================================================================
    function void error(string msg);
      errors++;
      if (errors <= max_errors_shown) $display("[%0d] MODEL ERROR: %s", now, msg);
    endfunction

    // ========================================================================
    // Pause sampling
    // ========================================================================
    function void sample_pause(longint t, bit [255:0] pause);
      now = t;
      foreach (pause_now[i]) begin
        pause_now[i] = pause[i];
        if (pause[i]) pause_last_high[i] = t;
      end
    endfunction

    function bit possibly_paused(int gq, longint t_lo, longint t_hi);
      int bit_index = (gq / qpp) * NUM_PRIO + cfg_prio_map[gq%qpp];
      if (dropmode[gq]) return 0;
      return pause_last_high[bit_index] >= t_lo - pause_slack;
    endfunction

    // ========================================================================
    // Enqueue request
    // ========================================================================
    function rp_packet on_enq(longint t, int len, int port, int prio, bit [31:0] dest,
                              int queue_index);
      rp_packet pkt = new(next_id++);
      bit [31:0] valid_dest;
      now = t;
      pkt.len = len;
      pkt.in_port = port;
      pkt.prio = prio;
      pkt.dest = dest;
      pkt.queue = queue_index;
      pkt.t_enq = t;
      pkt.ncells = (len + CELL_BYTES - 1) / CELL_BYTES;
      valid_dest = dest & ((32'd1 << num_ports) - 1);
      pkt.malformed = (len == 0) || (len > MAX_LEN) || (port >= num_ports) ||
                      (queue_index >= qpp) || (valid_dest == 0);
      pkt.dest = valid_dest;
      if (!pkt.malformed) begin
        for (int p = num_ports - 1; p >= 0; p--) if (valid_dest[p]) pkt.dport = p;
        pkt.gq = pkt.dport * qpp + queue_index;
        pkt.pg = port * NUM_PRIO + prio;
      end
      pend.push_back(pkt);
      n_enq++;
      return pkt;
    endfunction

    // ========================================================================
    // Admission bounds
    // ========================================================================
    function int over_min(int u, int pmin);
      return (u > pmin) ? u - pmin : 0;
    endfunction

    function int shared_lo();
      int sum = 0;
      foreach (used[g]) sum += over_min(used[g], cfg_prof_min[cfg_pg_prof[g]]) - hdrm_hi[g];
      return sum;
    endfunction

    function int shared_hi();
      int sum = 0;
      foreach (used[g]) sum += over_min(used[g], cfg_prof_min[cfg_pg_prof[g]]) - hdrm_lo[g];
      return sum;
    endfunction

    // Shared pool use as it may stand in the block, with every ingress
    // release since t_from still pending. Walker releases of multicast
    // packets can lag far behind the last copy.
    function int shared_hi_pending(longint t_from);
      int pending [int];
      int sum = 0;
      foreach (ing_rel[i]) begin
        if (ing_rel[i].t < t_from) continue;
        if (pending.exists(ing_rel[i].index)) pending[ing_rel[i].index] += ing_rel[i].cells;
        else pending[ing_rel[i].index] = ing_rel[i].cells;
      end
      foreach (used[g]) begin
        int u = used[g];
        if (pending.exists(g)) u += pending[g];
        sum += over_min(u, cfg_prof_min[cfg_pg_prof[g]]) - hdrm_lo[g];
      end
      return sum;
    endfunction

    // Cells of releases seen at or after t_from, per ingress group or queue
    function int window_cells(bit egress, int index, longint t_from);
      int sum = 0;
      if (egress) begin
        foreach (egr_rel[i])
        if (egr_rel[i].t >= t_from && egr_rel[i].index == index) sum += egr_rel[i].cells;
      end else begin
        foreach (ing_rel[i])
        if (ing_rel[i].t >= t_from && ing_rel[i].index == index) sum += ing_rel[i].cells;
      end
      return sum;
    endfunction

    function void prune_releases(longint t_keep);
      while (ing_rel.size() > 0 && ing_rel[0].t < t_keep) void'(ing_rel.pop_front());
      while (egr_rel.size() > 0 && egr_rel[0].t < t_keep) void'(egr_rel.pop_front());
      while (copy_rel.size() > 0 && copy_rel[0].t < t_keep) void'(copy_rel.pop_front());
    endfunction

    // Cells of the queue's first unstarted packets, which the block may have
    // picked already (two packet contexts per port)
    function int maybe_picked_cells(int gq);
      int sum = 0;
      int taken = 0;
      for (int i = 0; i < queues[gq].size(); i++) begin
        if (taken == 2) break;
        if (queues[gq][i].cells_out == 0 && !queues[gq][i].maybe) begin
          sum += queues[gq][i].ncells;
          taken++;
        end
      end
      return sum;
    endfunction

    function void update_xoff(int g);
      int pmin = cfg_prof_min[cfg_pg_prof[g]];
      int s_lo = over_min(used[g], pmin) - hdrm_hi[g];
      int s_hi = over_min(used[g], pmin) - hdrm_lo[g];
      int xo = cfg_prof_xoff[cfg_pg_prof[g]];
      int xn = cfg_prof_xon[cfg_pg_prof[g]];
      bit may_set = (s_hi >= xo) || (hdrm_hi[g] > 0);
      bit must_set = (s_lo >= xo) || (hdrm_lo[g] > 0);
      bit may_clr = (s_lo <= xn) && (hdrm_lo[g] == 0);
      bit must_clr = (s_hi <= xn) && (hdrm_hi[g] == 0);
      if (!pg_lossless(g)) xoff[g] = XOFF_LOW;
      else if (must_set) xoff[g] = XOFF_HIGH;
      else if (must_clr) xoff[g] = XOFF_LOW;
      else if (xoff[g] == XOFF_HIGH && !may_clr) xoff[g] = XOFF_HIGH;
      else if (xoff[g] == XOFF_LOW && !may_set) xoff[g] = XOFF_LOW;
      else xoff[g] = XOFF_UNKNOWN;
    endfunction

    // Decide what the block may and must do with the packet at its first
    // grant beat. Releases seen since the request (less the slack) may or may
    // not have reached the counters when the block decided.
    function void admission_bounds(rp_packet pkt, output bit must_admit, output bit may_admit,
                                   output int s_opt, output int s_pess, output bit hdrm_must,
                                   output bit hdrm_may);
      int g = pkt.pg;
      int prof = cfg_pg_prof[g];
      int pmin = cfg_prof_min[prof];
      int n = pkt.ncells;
      int win_g = window_cells(0, g, pkt.t_enq - REL_SLACK);
      int u_opt = used[g];
      int u_pess = used[g] + win_g;
      int st_lo = shared_lo();
      int st_hi = shared_hi_pending(pkt.t_enq - REL_SLACK);
      int h_lo = hdrm_lo[g];
      int h_hi = hdrm_hi[g] + win_g;
      bit lossless_g = pg_lossless(g);
      bit xlow_sure = (xoff[g] == XOFF_LOW) && (win_g == 0);
      bit xhigh_sure = (xoff[g] == XOFF_HIGH);
      longint free_lo, free_hi;
      bit shared_must, shared_may, ingress_must, ingress_may;
      int k_lo, k_hi;

      if (st_lo < 0) st_lo = 0;
      s_opt   = over_min(u_opt + n, pmin) - over_min(u_opt, pmin);
      s_pess  = over_min(u_pess + n, pmin) - over_min(u_pess, pmin);
      free_lo = cfg_shared_size - st_hi;
      free_hi = cfg_shared_size - st_lo;
      if (free_lo < 0) free_lo = 0;

      shared_must = (st_hi + s_pess <= cfg_shared_size) && (!lossless_g || xlow_sure);
      shared_may = (st_lo + s_opt <= cfg_shared_size) && (!lossless_g || !xhigh_sure);
      hdrm_must = lossless_g && !shared_may && (h_hi + s_pess <= cfg_prof_hdrm[prof]);
      hdrm_may = lossless_g && !shared_must && (h_lo + s_opt <= cfg_prof_hdrm[prof]);
      ingress_must = (s_pess == 0) || shared_must ||
                     (lossless_g && h_hi + s_pess <= cfg_prof_hdrm[prof]);
      ingress_may = (s_opt == 0) || shared_may || hdrm_may;

      // Every destination in parallel
      pkt.dest_must = '0;
      pkt.dest_may = '0;
      for (int d = 0; d < num_ports; d++) begin
        int gq = d * qpp + pkt.queue;
        int qu_opt = qused[gq] - maybe_picked_cells(gq);
        int qu_pess = qused[gq] + qmaybe[gq] + window_cells(1, gq, pkt.t_enq - REL_SLACK);
        bit lossless_q = q_lossless(gq);
        int a = cfg_q_alpha[gq];
        if (!pkt.dest[d]) continue;
        pkt.dest_must[d] = !dropmode_possible(gq, pkt) &&
            (lossless_q || s_pess == 0 || ((longint'(qu_pess + n) << 4) <= (free_lo << a)));
        pkt.dest_may[d] = !dropmode_sure(gq, pkt) &&
            (lossless_q || s_opt == 0 || ((longint'(qu_opt + n) << 4) <= (free_hi << a)));
        if (qu_opt + n > cfg_q_mark[gq]) pkt.dest_mark[d] = 1;
        else if (qu_pess + n <= cfg_q_mark[gq]) pkt.dest_mark[d] = 0;
        else pkt.dest_mark[d] = -1;
      end
      pkt.mark_exp = pkt.dest_mark[pkt.dport];

      // Copy pool, for two or more admitted destinations
      k_lo = $countones(pkt.dest_must);
      k_hi = $countones(pkt.dest_may);
      free_copies(pkt.t_enq, adm_free_lo, adm_free_hi);
      adm_copy_must = (k_hi < 2) || copy_fits(lossless_g, adm_free_lo, k_hi);
      adm_ingress_must = ingress_must;
      adm_ingress_may = ingress_may;

      must_admit = ingress_must && k_lo > 0 && adm_copy_must;
      may_admit = ingress_may && k_hi > 0 && (k_lo < 2 || copy_fits(lossless_g, adm_free_hi, k_lo));
    endfunction

    // ========================================================================
    // Grant beat
    // ========================================================================
    function void on_grant(longint t, int ptr, bit first, bit last, bit drop);
      rp_packet pkt;
      now = t;
      n_grant_beats++;
      prune_releases(t - 4096);
      if (granting == null) begin
        if (pend.size() == 0) begin
          error($sformatf("grant beat cell %0d with no request outstanding", ptr));
          return;
        end
        granting    = pend.pop_front();
        grant_index = 0;
        granting.t_first_grant = t;
        if (!first) error($sformatf("first grant beat of %s without first", granting.show()));
        decide(granting, drop);
      end
      pkt = granting;

      if (drop) begin
        if (!first || !last) error($sformatf("drop beat of %s without first and last", pkt.show()));
        granting = null;
        return;
      end
      if (pkt.dropped) begin
        error($sformatf("cell beat after drop of %s", pkt.show()));
        granting = null;
        return;
      end
      if (first != (grant_index == 0))
        error($sformatf("%s beat %0d first=%0b", pkt.show(), grant_index, first));
      if (last != (grant_index == pkt.ncells - 1))
        error($sformatf("%s beat %0d of %0d last=%0b", pkt.show(), grant_index, pkt.ncells, last));

      // Buffer model: the writer stores the cell now
      if (ptr < 0 || ptr >= num_cells) error($sformatf("grant pointer %0d out of range", ptr));
      else begin
        // A reference settled by this grant was released at an unknown
        // earlier cycle, so the same-cycle check applies to free pointers only
        bit was_free = !ptr_ref[ptr];
        if (ptr_ref[ptr] && !release_on_reuse(ptr) && !flush_on_reuse(ptr)) begin
          error($sformatf(
                "pointer %0d granted to %s while still referenced by pkt#%0d",
                ptr,
                pkt.show(),
                ptr_pkt[ptr]
                ));
          in_use--;
        end
        if (was_free && ptr_free_t[ptr] >= t)
          error($sformatf("pointer %0d granted in the cycle it was freed", ptr));
        ptr_ref[ptr]     = 1;
        ptr_written[ptr] = 1;
        ptr_grant_t[ptr] = t;
        ptr_pkt[ptr]     = pkt.id;
        ptr_owner[ptr]   = pkt;
        in_use++;
        if (in_use > in_use_max) in_use_max = in_use;
        if (in_use > num_cells) error("cells in use exceed the buffer");
      end
      pkt.cells.push_back(ptr);
      grant_index++;

      if (last || grant_index >= pkt.ncells) begin
        pkt.t_last_grant = t;
        store_packet(pkt);
        flush_arrival(pkt);
        granting = null;
      end
    endfunction

    function void decide(rp_packet pkt, bit drop);
      bit must_admit, may_admit, hdrm_must, hdrm_may;
      int s_opt, s_pess;

      if (pkt.malformed) begin
        n_malformed++;
        pkt.dropped = 1;
        if (!drop) error($sformatf("malformed %s was granted cells", pkt.show()));
        return;
      end

      admission_bounds(pkt, must_admit, may_admit, s_opt, s_pess, hdrm_must, hdrm_may);
      if (cfg_known) begin
        if (drop && must_admit)
          error($sformatf(
                "%s dropped but admissible (used=%0d qused=%0d)",
                pkt.show(),
                used[pkt.pg],
                qused[pkt.gq]
                ));
        if (!drop && !may_admit)
          error($sformatf(
                "%s admitted but must be dropped (used=%0d qused=%0d)",
                pkt.show(),
                used[pkt.pg],
                qused[pkt.gq]
                ));
        if (must_admit != may_admit) n_in_between++;
      end
      copy_xoff_arrival(pkt);

      if (drop) begin
        pkt.dropped = 1;
        n_drops++;
        if (dropmode_possible(pkt.gq, pkt)) n_dropmode_drops++;
        else if (pg_lossless(pkt.pg)) n_lossless_drops++;
        count_whole_drop(pkt);
        return;
      end

      // Charge the packet
      pkt.admitted = 1;
      n_admitted++;
      if (used[pkt.pg] < cfg_prof_min[cfg_pg_prof[pkt.pg]] &&
          used[pkt.pg] + pkt.ncells > cfg_prof_min[cfg_pg_prof[pkt.pg]] && s_opt == s_pess)
        n_min_crossings++;
      used[pkt.pg] += pkt.ncells;
      if (pg_lossless(pkt.pg) && s_pess > 0) begin
        if (hdrm_must) hdrm_lo[pkt.pg] += s_opt;
        if (hdrm_may) hdrm_hi[pkt.pg] += s_pess;
      end
      if (hdrm_hi[pkt.pg] > over_min(used[pkt.pg], cfg_prof_min[cfg_pg_prof[pkt.pg]]))
        hdrm_hi[pkt.pg] = over_min(used[pkt.pg], cfg_prof_min[cfg_pg_prof[pkt.pg]]);
      if (pkt.ncells == MAX_CELLS && hdrm_must && hdrm_lo[pkt.pg] == hdrm_hi[pkt.pg] &&
          hdrm_lo[pkt.pg] == cfg_prof_hdrm[cfg_pg_prof[pkt.pg]])
        n_hdrm_exact++;
      update_xoff(pkt.pg);
      charge_destinations(pkt);
    endfunction

    // ========================================================================
    // Multicast
    // ========================================================================
    function bit copy_fits(bit lossless, int free, int k);
      return lossless ? (k <= free) : (free - k > cfg_copy_reserve);
    endfunction

    function int copy_window(longint t_from);
      int sum = 0;
      foreach (copy_rel[i]) if (copy_rel[i].t >= t_from) sum += copy_rel[i].cells;
      return sum;
    endfunction

    // Free copies as the block may have counted them for a request at t_enq
    function void free_copies(longint t_enq, output int free_lo, output int free_hi);
      free_hi = num_copies - copies_lo;
      free_lo = num_copies - copies_hi - copy_window(t_enq - REL_SLACK);
      if (free_lo < 0) free_lo = 0;
    endfunction

    // Copy entries a packet holds. One admitted destination is unicast and
    // holds none, so an undecided copy leaves the lower bound at zero.
    function void copy_bounds(rp_packet pkt, output int lo, output int hi);
      int certain = pkt.copies_open + pkt.copies_done;
      lo = 0;
      hi = 0;
      if (!pkt.admitted) return;
      if (certain >= 2) begin
        lo = pkt.copies_open;
        hi = pkt.copies_open + pkt.copies_maybe;
      end else if (certain + pkt.copies_maybe >= 2) begin
        hi = pkt.copies_open + pkt.copies_maybe;
      end
    endfunction

    function void copy_account(rp_packet pkt, int sign);
      int lo, hi;
      copy_bounds(pkt, lo, hi);
      copies_lo += sign * lo;
      copies_hi += sign * hi;
    endfunction

    // Copy XOFF set by a lossless multicast arrival, admitted or not
    function void copy_xoff_arrival(rp_packet pkt);
      int k_lo = $countones(pkt.dest_must);
      int k_hi = $countones(pkt.dest_may);
      int g = pkt.pg;
      copy_xoff_release();
      if (!pg_lossless(g) || k_hi < 2) return;
      if (k_lo >= 2 && adm_ingress_must && adm_free_hi - k_lo < cfg_copy_xoff)
        copy_xoff[g] = XOFF_HIGH;
      else if (adm_free_lo - k_hi < cfg_copy_xoff && copy_xoff[g] == XOFF_LOW)
        copy_xoff[g] = XOFF_UNKNOWN;
    endfunction

    function void copy_xoff_release();
      int free_lo, free_hi;
      free_copies(now, free_lo, free_hi);
      foreach (copy_xoff[g]) begin
        if (copy_xoff[g] == XOFF_LOW) continue;
        if (free_lo > cfg_copy_xon) copy_xoff[g] = XOFF_LOW;
        else if (free_hi > cfg_copy_xon) copy_xoff[g] = XOFF_UNKNOWN;
      end
    endfunction

    // XOFF of a lossless group from its pool and from the copy pool
    function xoff_state_e xoff_expect(int port, int prio);
      int g = port * NUM_PRIO + prio;
      copy_xoff_release();
      if (xoff[g] == XOFF_HIGH || copy_xoff[g] == XOFF_HIGH) return XOFF_HIGH;
      if (xoff[g] == XOFF_LOW && copy_xoff[g] == XOFF_LOW) return XOFF_LOW;
      return XOFF_UNKNOWN;
    endfunction

    // Counters of a packet dropped whole
    function void count_whole_drop(rp_packet pkt);
      int k_lo = $countones(pkt.dest_must);
      int k_hi = $countones(pkt.dest_may);
      bit copy_sure = adm_ingress_must && k_lo > 0;
      bit copy_maybe = copy_sure || (adm_ingress_may && k_hi >= 2 && !adm_copy_must);
      bit ingress_sure = !adm_ingress_may;
      bit ingress_maybe = !adm_ingress_must;
      for (int d = 0; d < num_ports; d++) begin
        if (!pkt.dest[d]) continue;
        q_drops_lo[d*qpp+pkt.queue]++;
        q_drops_hi[d*qpp+pkt.queue]++;
      end
      if (pg_lossless(pkt.pg)) begin
        lossless_drops_lo += ingress_sure || copy_sure;
        lossless_drops_hi += ingress_maybe || copy_maybe;
      end else begin
        copy_drops_lo += copy_sure;
        copy_drops_hi += copy_maybe;
      end
    endfunction

    // Queue charges and drops of an admitted packet
    function void charge_destinations(rp_packet pkt);
      bit [31:0] maybe_dest;
      if (pkt.dest_must == 0 && $countones(pkt.dest_may) == 1) pkt.dest_must = pkt.dest_may;
      maybe_dest = pkt.dest_may & ~pkt.dest_must;
      for (int d = 0; d < num_ports; d++) begin
        int gq = d * qpp + pkt.queue;
        if (!pkt.dest[d]) continue;
        if (pkt.dest_must[d]) begin
          qused[gq] += pkt.ncells;
        end else if (maybe_dest[d]) begin
          qmaybe[gq] += pkt.ncells;
          q_drops_hi[gq]++;
        end else begin
          q_drops_lo[gq]++;
          q_drops_hi[gq]++;
        end
      end
      if (pkt.dest_may != pkt.dest) n_partial++;

      if ($countones(pkt.dest_may) == 1) begin
        for (int d = 0; d < num_ports; d++) if (pkt.dest_may[d]) pkt.dport = d;
        pkt.gq       = pkt.dport * qpp + pkt.queue;
        pkt.mark_exp = pkt.dest_mark[pkt.dport];
        return;
      end
      pkt.copies_open  = $countones(pkt.dest_must);
      pkt.copies_maybe = $countones(maybe_dest);
      n_multicast++;
      if (maybe_dest != 0) n_maybe++;
      copy_account(pkt, 1);
    endfunction

    // Queue entries at the last grant, one copy per destination in port order.
    // The copy unit appends one entry per cycle and a packet waits behind the
    // copies of the one before, so a copy takes the latest cycle by which it
    // can have been appended as its grant time. A new copy and a copy read
    // take turns for a bank once the other bank has no free entry, so while
    // half the pool or more may be in use each copy is given two cycles. A
    // copy that the block appends later than this takes its real append cycle
    // when its appends are checked.
    function void store_packet(rp_packet pkt);
      int free_lo;
      int free_hi;
      int copy_cycles;
      free_copies(pkt.t_last_grant, free_lo, free_hi);
      copy_cycles = (2 * free_lo <= num_copies) ? 2 : 1;
      if (append_end < pkt.t_last_grant) append_end = pkt.t_last_grant;
      app_wait.push_back(pkt);
      pkt.app_due = app_watch;
      if (pkt.copies_open + pkt.copies_maybe == 0) begin
        append_end++;
        queues[pkt.gq].push_back(pkt);
        return;
      end
      for (int d = 0; d < num_ports; d++) begin
        rp_packet copy;
        if (!pkt.dest_may[d]) continue;
        copy               = new(pkt.id);
        copy.parent        = pkt;
        copy.len           = pkt.len;
        copy.ncells        = pkt.ncells;
        copy.in_port       = pkt.in_port;
        copy.prio          = pkt.prio;
        copy.dest          = pkt.dest;
        copy.queue         = pkt.queue;
        copy.pg            = pkt.pg;
        copy.admitted      = 1;
        copy.dport         = d;
        copy.gq            = d * qpp + pkt.queue;
        copy.mark_exp      = pkt.dest_mark[d];
        copy.cells         = pkt.cells;
        copy.t_enq         = pkt.t_enq;
        copy.t_first_grant = pkt.t_first_grant;
        append_end += copy_cycles;
        copy.t_last_grant = append_end;
        copy.maybe        = !pkt.dest_must[d];
        pkt.copies.push_back(copy);
        queues[copy.gq].push_back(copy);
        n_copies++;
      end
    endfunction

    // Appends of one packet as the block made them, in order, against the
    // entries listed at its last grant. A listed copy may be left out only
    // while undecided, and the block's choice then settles it.
    function void on_appends(longint t, int id, int app_queue[$], bit app_copy[$],
                             longint app_time[$]);
      rp_packet pkt;
      bit       appended [$];
      int       next = 0;
      now = t;
      n_app_packets++;
      if (app_wait.size() == 0) begin
        error($sformatf("appends of packet %0d with no stored packet waiting", id));
        return;
      end
      pkt = app_wait.pop_front();
      if (pkt.cells.size() == 0 || pkt.cells[0] != id)
        error($sformatf("appends of packet %0d, expected those of %s", id, pkt.show()));

      // Unicast
      if (pkt.copies.size() == 0) begin
        if (app_queue.size() != 1 || app_copy[0] || app_queue[0] != pkt.gq)
          error($sformatf(
                "%s appended as %0d entries, first to queue %0d copy %0b, not one to queue %0d",
                pkt.show(),
                app_queue.size(),
                app_queue[0],
                app_copy[0],
                pkt.gq
                ));
        return;
      end

      // Copies in port order
      foreach (pkt.copies[i]) appended.push_back(0);
      foreach (app_queue[a]) begin
        while (next < pkt.copies.size() && pkt.copies[next].gq != app_queue[a]) begin
          if (!pkt.copies[next].maybe)
            error($sformatf(
                  "%s listed for queue %0d but not appended",
                  pkt.copies[next].show(),
                  pkt.copies[next].gq
                  ));
          next++;
        end
        if (next >= pkt.copies.size()) begin
          error($sformatf(
                "%s appended to queue %0d, which it lists no copy for after entry %0d",
                pkt.show(),
                app_queue[a],
                a
                ));
          break;
        end
        if (app_copy[a] != (app_queue.size() >= 2))
          error($sformatf(
                "%s entry %0d of %0d to queue %0d has copy flag %0b",
                pkt.show(),
                a,
                app_queue.size(),
                app_queue[a],
                app_copy[a]
                ));
        appended[next] = 1;
        if (app_time[a] > pkt.copies[next].t_last_grant) begin
          pkt.copies[next].t_last_grant = app_time[a];
          n_app_late++;
        end
        next++;
      end
      for (; next < pkt.copies.size(); next++)
      if (!pkt.copies[next].maybe)
        error(
            $sformatf(
            "%s listed for queue %0d but not appended", pkt.copies[next].show(), pkt.copies[next].gq
            ));
      pkt.app_due = 0;

      // Undecided copies follow the block. Appended ones go first, so that
      // a packet left with one entry is not taken for unicast too early.
      foreach (pkt.copies[i])
      if (pkt.copies[i].maybe && appended[i]) resolve_maybe(pkt.copies[i], 1);
      foreach (pkt.copies[i])
      if (pkt.copies[i].maybe && !appended[i]) resolve_maybe(pkt.copies[i], 0);
      if (app_queue.size() == 1) pkt.per_cell = 1;
      foreach (pkt.copies[i])
      if (appended[i] && dropmode[pkt.copies[i].gq] && !pkt.copies[i].finished &&
          !pkt.copies[i].dropped)
        flush_entry(pkt.copies[i], t);
    endfunction

    // Entry that starts on the queue with cell ptr. Undecided copies ahead
    // of it were never appended by the block.
    function rp_packet pop_entry(int gq, int ptr);
      while (queues[gq].size() > 0 && queues[gq][0].maybe && queues[gq][0].cells[0] != ptr)
      resolve_maybe(queues[gq][0], 0);
      if (queues[gq].size() == 0) return null;
      if (queues[gq][0].maybe) resolve_maybe(queues[gq][0], 1);
      return queues[gq].pop_front();
    endfunction

    function void resolve_maybe(rp_packet copy, bit appended);
      rp_packet pkt = copy.parent;
      int       index = -1;
      if (!copy.maybe) return;
      copy_account(pkt, -1);
      copy.maybe = 0;
      pkt.copies_maybe--;
      qmaybe[copy.gq] -= copy.ncells;
      if (appended) begin
        pkt.copies_open++;
        qused[copy.gq] += copy.ncells;
        q_drops_hi[copy.gq]--;
      end else begin
        copy.dropped = 1;
        q_drops_lo[copy.gq]++;
        for (int i = 0; i < queues[copy.gq].size(); i++) if (queues[copy.gq][i] == copy) index = i;
        if (index >= 0) queues[copy.gq].delete(index);
      end
      copy_account(pkt, 1);
      if (appended) return;

      // The packet was admitted, so a last undecided copy was appended
      if (pkt.copies_open + pkt.copies_done == 0 && pkt.copies_maybe == 1)
        foreach (pkt.copies[i]) if (pkt.copies[i].maybe) resolve_maybe(pkt.copies[i], 1);
      try_finish(pkt, now);
    endfunction

    function void settle_packet(rp_packet pkt);
      foreach (pkt.copies[i]) if (pkt.copies[i].maybe) resolve_maybe(pkt.copies[i], 0);
    endfunction

    // Undecided copies still queued once the block has drained were dropped
    function void settle_maybes();
      foreach (queues[q])
      for (int i = queues[q].size() - 1; i >= 0; i--)
      if (i < queues[q].size() && queues[q][i].maybe) resolve_maybe(queues[q][i], 0);
    endfunction

    // Latest cycle in which the walker completes work handed to it at t
    function longint walker_release(longint t, int reads);
      if (walk_end < t + WALK_DELAY) walk_end = t + WALK_DELAY;
      walk_end += WALK_CYCLES * reads;
      return walk_end;
    endfunction

    function void free_cell(int ptr, rp_packet owner, longint t);
      if (ptr < 0 || ptr >= num_cells || !ptr_ref[ptr] || ptr_owner[ptr] != owner) return;
      ptr_ref[ptr]     = 0;
      ptr_written[ptr] = 0;
      ptr_free_t[ptr]  = t;
      in_use--;
    endfunction

    // The last copy is gone: the walker frees the cells and the ingress
    // accounting. A release made early while a copy was undecided is kept.
    function void try_finish(rp_packet pkt, longint t);
      if (pkt.finished || pkt.copies_open != 0 || pkt.copies_maybe != 0) return;
      pkt.finished = 1;
      foreach (pkt.cells[i]) free_cell(pkt.cells[i], pkt, t);
      if (pkt.ing_released) begin
        pkt.ing_rel.t = walker_release(t, pkt.ncells);
      end else begin
        release_ingress(pkt.pg, pkt.ncells);
        pkt.ing_rel = new(walker_release(t, pkt.ncells), pkt.pg, pkt.ncells);
        ing_rel.push_back(pkt.ing_rel);
        pkt.ing_released = 1;
      end
    endfunction

    // A copy left its queue, at its last cell or in a flush
    function void copy_done(rp_packet pkt, longint t, bit walked);
      rp_release rel;
      bit        copied = (pkt.copies_open + pkt.copies_done + pkt.copies_maybe >= 2);
      copy_account(pkt, -1);
      pkt.copies_open--;
      pkt.copies_done++;
      copy_account(pkt, 1);
      if (copied && !pkt.per_cell) begin
        rel = new(walked ? walker_release(t, 1) : t, -1, 1);
        copy_rel.push_back(rel);
      end
      try_finish(pkt, t);

      // With only undecided copies left the packet may have been unicast,
      // and then its ingress accounting is already back
      if (!pkt.finished && pkt.copies_open == 0 && !pkt.ing_released) begin
        release_ingress(pkt.pg, pkt.ncells);
        pkt.ing_rel = new(OPEN_RELEASE, pkt.pg, pkt.ncells);
        ing_rel.push_back(pkt.ing_rel);
        pkt.ing_released = 1;
      end
      copy_xoff_release();
    endfunction

    // The block granted a pointer that a packet with undecided copies still
    // holds. This is legal only if those copies were never appended.
    function bit release_on_reuse(int ptr);
      rp_packet pkt = ptr_owner[ptr];
      rp_packet sent;
      int       index = -1;
      if (pkt == null || pkt.copies_maybe == 0) return 0;
      if (pkt.copies_open == 1 && pkt.copies_done == 0) begin
        foreach (pkt.copies[i])
        if (!pkt.copies[i].maybe && !pkt.copies[i].dropped) sent = pkt.copies[i];
        foreach (pkt.cells[i]) if (pkt.cells[i] == ptr) index = i;
        if (sent == null || index < 0 || index >= sent.cells_out) return 0;
      end else if (pkt.copies_open != 0) begin
        return 0;
      end
      settle_packet(pkt);

      // Unicast after all: its cells go back one by one as they leave
      if (pkt.copies_open == 1) begin
        pkt.per_cell = 1;
        for (int i = 0; i < sent.cells_out; i++) free_cell(pkt.cells[i], pkt, now);
      end
      return !ptr_ref[ptr];
    endfunction

    // The cells of a multicast packet were reused. This is legal when every
    // copy still open was a flush candidate, because the flush took them.
    function bit flush_copies_on_reuse(rp_packet pkt, int ptr);
      if (pkt.copies_maybe != 0) return 0;
      foreach (pkt.copies[i]) begin
        if (pkt.copies[i].dropped || pkt.copies[i].finished) continue;
        if (!pkt.copies[i].flush_cand || pkt.copies[i].cells_out != 0) return 0;
      end
      foreach (pkt.copies[i])
      if (!pkt.copies[i].dropped && !pkt.copies[i].finished) flush_entry(pkt.copies[i], now);
      return !ptr_ref[ptr];
    endfunction

    // An entry taken off its queue by a flush. A unicast packet is freed by
    // the walker, and a copy only returns its reference.
    function void release_entry(rp_packet entry, longint t);
      rp_release rel;
      int        index = -1;
      now = t;
      if (entry.maybe) resolve_maybe(entry, 1);
      for (int i = 0; i < queues[entry.gq].size(); i++) if (queues[entry.gq][i] == entry) index = i;
      if (index >= 0) queues[entry.gq].delete(index);
      qused[entry.gq] -= entry.ncells;
      rel = new(t, entry.gq, entry.ncells);
      egr_rel.push_back(rel);
      if (entry.parent != null) begin
        entry.finished = 1;
        copy_done(entry.parent, t, 1);
        return;
      end
      foreach (entry.cells[i]) free_cell(entry.cells[i], entry, t);
      release_ingress(entry.pg, entry.ncells);
      rel = new(walker_release(t, entry.ncells), entry.pg, entry.ncells);
      ing_rel.push_back(rel);
    endfunction

    // ========================================================================
    // Dequeue cell
    // ========================================================================
    function void on_deq(longint t, int ptr, int port, int queue_index, bit first, bit last,
                         int bytes, bit mark);
      rp_packet pkt;
      rp_release rel;
      int gq;
      int index;
      int exp_bytes;
      now = t;
      n_deq_cells++;
      if (port >= num_ports || queue_index >= qpp) begin
        error($sformatf("m_deq port %0d queue %0d out of range", port, queue_index));
        return;
      end
      gq = port * qpp + queue_index;

      // Buffer model
      if (ptr >= num_cells) error($sformatf("m_deq pointer %0d out of range", ptr));
      else if (!ptr_written[ptr] || ptr_grant_t[ptr] >= t)
        error($sformatf("m_deq reads pointer %0d before it was written", ptr));

      // Packet in progress on the port
      pkt = port_cur[port];
      if (pkt == null) begin
        if (!first) begin
          error($sformatf("port %0d cell %0d without first and no packet in progress", port, ptr));
          return;
        end
        skip_flushed(gq, ptr);
        pkt = pop_entry(gq, ptr);
        if (pkt == null) begin
          error($sformatf(
                "port %0d queue %0d sends a packet start at cell %0d but the model queue is empty",
                port,
                queue_index,
                ptr
                ));
          return;
        end
        port_cur[port] = pkt;
        pkt.t_first_deq = t;
        rel = new(t, gq, pkt.ncells);
        egr_rel.push_back(rel);
        qused[gq] -= pkt.ncells;
        check_pick(pkt);
        if (pkt.mark_exp >= 0 && mark != pkt.mark_exp)
          error($sformatf("%s mark %0b, expected %0d", pkt.show(), mark, pkt.mark_exp));
        if (mark) n_marks++;
        if (mark) q_marks_seen[gq]++;
      end else if (first) begin
        error($sformatf(
              "port %0d first cell while %s has %0d of %0d cells out",
              port,
              pkt.show(),
              pkt.cells_out,
              pkt.ncells
              ));
      end

      index = pkt.cells_out;
      if (pkt.gq != gq)
        error($sformatf("port %0d queue %0d cell interleaves %s", port, queue_index, pkt.show()));
      if (index < pkt.cells.size() && pkt.cells[index] != ptr)
        error($sformatf("%s cell %0d is %0d, expected %0d", pkt.show(), index, ptr, pkt.cells[index]
              ));
      if (last != (index == pkt.ncells - 1))
        error($sformatf("%s cell %0d of %0d last=%0b", pkt.show(), index, pkt.ncells, last));
      exp_bytes = (index == pkt.ncells - 1) ? pkt.len - CELL_BYTES * (pkt.ncells - 1) : CELL_BYTES;
      if (bytes != exp_bytes)
        error($sformatf("%s cell %0d bytes %0d, expected %0d", pkt.show(), index, bytes, exp_bytes
              ));
      port_deq_bytes[port] += bytes;

      // Unicast cell released at its handshake, copy cells by the walker
      if (ptr < num_cells && (pkt.parent == null || pkt.parent.per_cell)) begin
        if (ptr_ref[ptr]) in_use--;
        ptr_ref[ptr]     = 0;
        ptr_written[ptr] = 0;
        ptr_free_t[ptr]  = t;
      end

      pkt.cells_out++;
      if (last || pkt.cells_out >= pkt.ncells) begin
        pkt.t_last_deq = t;
        pkt.finished   = 1;
        port_cur[port] = null;
        n_deq_pkts++;
        if (pkt.parent != null) begin
          copy_done(pkt.parent, t, 0);
        end else begin
          rel = new(t, pkt.pg, pkt.ncells);
          ing_rel.push_back(rel);
          release_ingress(pkt.pg, pkt.ncells);
        end
      end
    endfunction

    function void release_ingress(int g, int n);
      used[g] -= n;
      hdrm_lo[g] = (hdrm_lo[g] > n) ? hdrm_lo[g] - n : 0;
      hdrm_hi[g] = (hdrm_hi[g] > n) ? hdrm_hi[g] - n : 0;
      if (used[g] < 0) error($sformatf("ingress group %0d released below zero", g));
      update_xoff(g);
    endfunction

    // ========================================================================
    // Drop mode
    // ========================================================================
    // The model follows the storms and restores that the block declares
    function void enter_dropmode(int gq, longint t);
      now          = t;
      dropmode[gq] = 1;
      storm_t[gq]  = t;
      for (int i = queues[gq].size() - 1; i >= 0; i--) begin
        if (undecided(queues[gq][i])) continue;
        if (i < MAYBE_PICKED) begin
          queues[gq][i].flush_cand = 1;
          flush_cands[gq]++;
        end else begin
          flush_entry(queues[gq][i], t);
        end
      end
    endfunction

    function void leave_dropmode(int gq, longint t);
      now           = t;
      dropmode[gq]  = 0;
      restore_t[gq] = t;
    endfunction

    // Every flushed entry and every released append counts one queue drop
    function void flush_entry(rp_packet entry, longint t);
      if (entry.flush_cand) flush_cands[entry.gq]--;
      entry.flush_cand = 0;
      n_flushed++;
      q_drops_lo[entry.gq]++;
      q_drops_hi[entry.gq]++;
      release_entry(entry, t);
    endfunction

    // Drop mode as the admission stage may have seen it between the request
    // and the first grant
    function bit dropmode_possible(int gq, rp_packet pkt);
      if (dropmode[gq]) return 1;
      return restore_t[gq] >= 0 && restore_t[gq] + DROPMODE_SLACK >= pkt.t_enq;
    endfunction

    function bit dropmode_sure(int gq, rp_packet pkt);
      return dropmode[gq] && storm_t[gq] + DROPMODE_SLACK < pkt.t_enq;
    endfunction

    // An entry appended to a flush-pending or drop-mode queue is released
    function void flush_arrival(rp_packet pkt);
      if (pkt.copies.size() == 0) begin
        if (dropmode[pkt.gq]) flush_entry(pkt, now);
        return;
      end
      foreach (pkt.copies[i])
      if (dropmode[pkt.copies[i].gq] && !pkt.copies[i].dropped && !undecided(pkt.copies[i]))
        flush_entry(pkt.copies[i], now);
    endfunction

    // A copy that the block may or may not append is settled at its append
    function bit undecided(rp_packet entry);
      return entry.maybe && entry.parent != null && entry.parent.app_due;
    endfunction

    // Candidates ahead of the entry now starting were flushed
    function void skip_flushed(int gq, int ptr);
      while (queues[gq].size() > 0 && queues[gq][0].flush_cand && queues[gq][0].cells[0] != ptr)
      flush_entry(queues[gq][0], now);
    endfunction

    // The block granted a pointer of a candidate, so the flush took it
    function bit flush_on_reuse(int ptr);
      rp_packet owner = ptr_owner[ptr];
      if (owner != null && owner.copies.size() != 0) return flush_copies_on_reuse(owner, ptr);
      if (owner == null || !owner.flush_cand || owner.cells_out != 0) return 0;
      flush_entry(owner, now);
      return !ptr_ref[ptr];
    endfunction

    // Candidates still queued well after the restore were flushed
    function void settle_flush(longint t);
      foreach (flush_cands[gq]) begin
        if (flush_cands[gq] == 0 || dropmode[gq] || t - restore_t[gq] < RESTORE_SETTLE) continue;
        for (int i = queues[gq].size() - 1; i >= 0; i--)
        if (queues[gq][i].flush_cand) flush_entry(queues[gq][i], t);
        flush_cands[gq] = 0;
      end
    endfunction

    // ========================================================================
    // Scheduler legality
    // ========================================================================

    // Earliest cycle in which the block can have picked the packet that the
    // port sends next: the context it needs was freed by the packet two back.
    function longint pick_window_lo(int port);
      int n = port_hist[port].size();
      if (n < 2) return 0;
      return port_hist[port][n-2].t_last_deq - PICK_SLACK;
    endfunction

    // The queue held an unpicked packet, appended well before t, all through
    // [t, pick of the packet now departing], and was not in flight.
    function bit surely_backlogged(int gq, longint t);
      rp_packet head;
      if (queues[gq].size() == 0) return 0;
      head = queues[gq][0];
      if (head.cells_out != 0 || head.maybe) return 0;
      if (dropmode[gq] || head.flush_cand) return 0;
      if (head.t_last_grant > t - PICK_SLACK) return 0;
      if (drr_last_pkt[gq] != null && drr_last_pkt[gq].t_last_deq < 0) return 0;
      if (drr_last_pkt[gq] != null && drr_last_pkt[gq].t_last_deq > t - PICK_SLACK) return 0;
      return 1;
    endfunction

    function bit surely_eligible(int gq, longint t_lo, longint t_hi);
      if (t_lo < 0) return 0;
      return surely_backlogged(gq, t_lo) && !possibly_paused(gq, t_lo, t_hi);
    endfunction

    // The network-control queue held a packet, appended well before t_lo,
    // all through [t_lo, t_hi] and was not paused. Strict priority holds the
    // port's DRR picks while it is in flight too, so its previous packet is
    // not asked about.
    function bit surely_holds_control(int port, longint t_lo, longint t_hi);
      int gq = port * qpp + nc_queue;
      rp_packet head;
      if (t_lo < 0 || queues[gq].size() == 0) return 0;
      head = queues[gq][0];
      if (head.cells_out != 0 || head.maybe) return 0;
      if (dropmode[gq] || head.flush_cand) return 0;
      if (head.t_last_grant > t_lo - PICK_SLACK) return 0;
      return !possibly_paused(gq, t_lo, t_hi);
    endfunction

    // Until the register map gives the reset quanta, a quantum is only known
    // to lie between one maximum frame and the largest register value.
    function int quantum_lo(bit known, int value);
      return (known || quanta_known) ? value : MAX_LEN;
    endfunction

    function int quantum_hi(bit known, int value);
      return (known || quanta_known) ? value : QUANTUM_MAX;
    endfunction

    // Quanta programmed by a test
    function void set_quanta(int port, int queue_quanta[], int group_quanta[]);
      for (int q = 0; q < qpp; q++) begin
        cfg_q_quantum[port*qpp+q]   = queue_quanta[q];
        q_quantum_known[port*qpp+q] = 1;
      end
      for (int g = 0; g < class_groups; g++) begin
        cfg_g_quantum[port*class_groups+g]   = group_quanta[g];
        g_quantum_known[port*class_groups+g] = 1;
      end
    endfunction

    // The pointer reaches a queue or group: a quantum is added while the
    // deficit is zero or negative.
    function void replenish(ref int lo, ref int hi, input bit known, input int quantum);
      int qlo = quantum_lo(known, quantum);
      int qhi = quantum_hi(known, quantum);
      if (qlo <= 0) return;
      if (lo == hi && hi <= 0 && qlo == qhi) begin
        while (hi <= 0) hi += qlo;
        lo = hi;
      end else if (hi <= 0) begin
        lo = (lo + qlo > 0) ? lo + qlo : 1;
        hi = (hi + qhi > 0) ? hi + qhi : qhi;
      end else if (lo <= 0) begin
        lo = 1;
        if (hi < qhi) hi = qhi;
      end
    endfunction

    function void check_pick(rp_packet pkt);
      int     port = pkt.dport;
      int     q = pkt.queue;
      int     base = port * qpp;
      int     g = group_of(q);
      int     cg;
      int     cq;
      longint lo = pick_window_lo(port);
      longint hi = pkt.t_first_deq;

      if (port == trace_port)
        $display(
            {
              "[%0d] trace: port %0d picks q%0d %s appended %0d, window %0d..%0d, ",
              "gdef %0d..%0d, qdef %0d..%0d"
            },
            now,
            port,
            q,
            pkt.show(),
            pkt.t_last_grant,
            lo,
            hi,
            drr_gdef_lo[port][g],
            drr_gdef_hi[port][g],
            drr_qdef_lo[pkt.gq],
            drr_qdef_hi[pkt.gq]
        );
      port_hist[port].push_back(pkt);
      if (port_hist[port].size() > 4) void'(port_hist[port].pop_front());

      if (!drr_check_enable) begin
        drr_last_pkt[pkt.gq] = pkt;
        return;
      end

      // Strict priority of network control
      if (q != nc_queue && port_hist[port].size() >= 3 && surely_holds_control(port, lo, hi))
        error($sformatf(
              "port %0d picked queue %0d while network control held %s, appended %0d",
              port,
              q,
              queues[base+nc_queue][0].show(),
              queues[base+nc_queue][0].t_last_grant
              ));

      if (q == nc_queue) begin
        drr_last_pkt[pkt.gq] = pkt;
        return;
      end

      // Group level
      cg = drr_cur_g[port];
      if (cg != g) begin
        if (cg >= 0 && drr_gdef_lo[port][cg] > 0 && group_surely_eligible(
                port, cg, lo, hi
            ) && !group_possibly_emptied(
                port, cg, null
            ))
          error($sformatf(
                "port %0d left group %0d with deficit %0d while it was eligible",
                port,
                cg,
                drr_gdef_lo[port][cg]
                ));
        if (cg >= 0) check_group_skips(port, cg, g, lo, hi);
        if (group_possibly_emptied(port, g, pkt)) begin
          if (drr_gdef_lo[port][g] > 0) drr_gdef_lo[port][g] = 0;
        end
        replenish(drr_gdef_lo[port][g], drr_gdef_hi[port][g], g_quantum_known[port*class_groups+g],
                  cfg_g_quantum[port*class_groups+g]);
        drr_cur_g[port] = g;
      end else begin
        // A group that emptied since its last pick lost its positive deficit
        if (group_possibly_emptied(port, g, pkt) && drr_gdef_lo[port][g] > 0)
          drr_gdef_lo[port][g] = 0;
        if (drr_gdef_lo[port][g] <= 0) begin
          // The group may have run out, in which case the pointer wrapped
          if (drr_gdef_hi[port][g] <= 0) check_group_skips(port, g, g, lo, hi);
          replenish(drr_gdef_lo[port][g], drr_gdef_hi[port][g],
                    g_quantum_known[port*class_groups+g], cfg_g_quantum[port*class_groups+g]);
        end
      end
      drr_gdef_lo[port][g] -= pkt.len;
      drr_gdef_hi[port][g] -= pkt.len;
      drr_g_last_lo[port][g] = lo;

      // Queue level
      cq = drr_cur_q[port][g];
      if (cq != q) begin
        if (cq >= 0 && drr_qdef_lo[base+cq] > 0 && surely_eligible(
                base + cq, lo, hi
            ) && !possibly_emptied(
                base + cq, drr_q_last_lo[base+cq], null
            ))
          error($sformatf(
                {
                  "port %0d left queue %0d with deficit %0d while it was eligible ",
                  "(head %s appended %0d, previous ended %0d)"
                },
                port,
                cq,
                drr_qdef_lo[base+cq],
                queues[base+cq][0].show(),
                queues[base+cq][0].t_last_grant,
                drr_last_pkt[base+cq].t_last_deq
                ));
        if (cq >= 0) check_queue_skips(port, g, cq, q, lo, hi);
        possibly_cleared(base + q, pkt);
        replenish(drr_qdef_lo[base+q], drr_qdef_hi[base+q], q_quantum_known[base+q],
                  cfg_q_quantum[base+q]);
        drr_cur_q[port][g] = q;
      end else begin
        // A queue that emptied since its last pick lost its positive deficit
        possibly_cleared(base + q, pkt);
        if (drr_qdef_lo[base+q] <= 0) begin
          if (drr_qdef_hi[base+q] <= 0) check_queue_skips(port, g, q, q, lo, hi);
          replenish(drr_qdef_lo[base+q], drr_qdef_hi[base+q], q_quantum_known[base+q],
                    cfg_q_quantum[base+q]);
        end
      end
      drr_qdef_lo[base+q] -= pkt.len;
      drr_qdef_hi[base+q] -= pkt.len;
      drr_last_pkt[pkt.gq]  = pkt;
      drr_q_last_lo[pkt.gq] = lo;

      // Weighted shares
      drr_bytes_port[port] += pkt.len;
      drr_bytes_g[port][g] += pkt.len;
      drr_bytes_q[pkt.gq] += pkt.len;
      if (fair_enable) check_share(port);
    endfunction

    // A positive deficit is cleared if the queue may have gone empty since
    // its last pick. The packet now departing is already off the model queue.
    function bit possibly_emptied(int gq, longint last_lo, rp_packet picked);
      rp_packet head = picked;
      if (head == null || head.gq != gq) begin
        if (queues[gq].size() == 0) return 1;
        head = queues[gq][0];
      end
      return head.t_last_grant > last_lo - PICK_SLACK;
    endfunction

    function void possibly_cleared(int gq, rp_packet picked);
      if (possibly_emptied(gq, drr_q_last_lo[gq], picked) && drr_qdef_lo[gq] > 0)
        drr_qdef_lo[gq] = 0;
    endfunction

    function bit group_possibly_emptied(int port, int g, rp_packet picked);
      for (int q = g * qpg; q < (g + 1) * qpg; q++)
      if (q != nc_queue && !possibly_emptied(port * qpp + q, drr_g_last_lo[port][g], picked))
        return 0;
      return 1;
    endfunction

    // The pointer went from one queue to the next DRR queue of the group. A
    // queue passed on the way that was surely eligible, and whose deficit
    // would have been positive, had to be picked. The direction of the
    // pointer is not specified, so a pass is reported only if both
    // directions pass such a queue.
    function bit queue_would_pick(int port, int r, longint lo, longint hi);
      int gq = port * qpp + r;
      if (r == nc_queue) return 0;
      return surely_eligible(
          gq, lo, hi
      ) && drr_qdef_lo[gq] + quantum_lo(
          q_quantum_known[gq], cfg_q_quantum[gq]
      ) > 0;
    endfunction

    function bit group_would_pick(int port, int r, longint lo, longint hi);
      return group_surely_eligible(port, r, lo, hi) && drr_gdef_lo[port][r] +
          quantum_lo(g_quantum_known[port*class_groups+r], cfg_g_quantum[port*class_groups+r]) > 0;
    endfunction

    function void check_queue_skips(int port, int g, int from_q, int to_q, longint lo, longint hi);
      int first = g * qpg;
      int passed[2];
      for (int dir = 0; dir < 2; dir++) begin
        int r = from_q - first;
        passed[dir] = -1;
        for (int k = 0; k < qpg; k++) begin
          r = (dir == 0) ? (r + 1) % qpg : (r + qpg - 1) % qpg;
          if (first + r == to_q) break;
          if (passed[dir] < 0 && queue_would_pick(port, first + r, lo, hi)) passed[dir] = first + r;
        end
      end
      if (passed[0] >= 0 && passed[1] >= 0)
        error($sformatf(
              "port %0d passed queue %0d on the way from %0d to %0d while it was eligible (%s)",
              port,
              passed[0],
              from_q,
              to_q,
              queue_state(
                  port * qpp + passed[0]
              )
              ));
    endfunction

    function void check_group_skips(int port, int from_g, int to_g, longint lo, longint hi);
      int passed[2];
      for (int dir = 0; dir < 2; dir++) begin
        int r = from_g;
        passed[dir] = -1;
        for (int k = 0; k < class_groups; k++) begin
          r = (dir == 0) ? (r + 1) % class_groups : (r + class_groups - 1) % class_groups;
          if (r == to_g) break;
          if (passed[dir] < 0 && group_would_pick(port, r, lo, hi)) passed[dir] = r;
        end
      end
      if (passed[0] >= 0 && passed[1] >= 0)
        error($sformatf(
              "port %0d passed group %0d on the way from %0d to %0d while it was eligible (%s)",
              port,
              passed[0],
              from_g,
              to_g,
              group_state(
                  port, passed[0]
              )
              ));
    endfunction

    function string queue_state(int gq);
      string text = $sformatf("q%0d deficit %0d..%0d", gq % qpp, drr_qdef_lo[gq], drr_qdef_hi[gq]);
      if (queues[gq].size() > 0)
        text = {
          text,
          $sformatf(", head pkt#%0d appended %0d", queues[gq][0].id, queues[gq][0].t_last_grant)
        };
      if (drr_last_pkt[gq] != null)
        text = {
          text,
          $sformatf(
              ", previous pkt#%0d ended %0d", drr_last_pkt[gq].id, drr_last_pkt[gq].t_last_deq
          )
        };
      return text;
    endfunction

    function string group_state(int port, int g);
      string text = $sformatf("deficit %0d..%0d", drr_gdef_lo[port][g], drr_gdef_hi[port][g]);
      for (int q = g * qpg; q < (g + 1) * qpg; q++)
      if (q != nc_queue) text = {text, "; ", queue_state(port * qpp + q)};
      return text;
    endfunction

    function bit group_surely_eligible(int port, int g, longint lo, longint hi);
      for (int q = g * qpg; q < (g + 1) * qpg; q++)
      if (q != nc_queue && surely_eligible(port * qpp + q, lo, hi)) return 1;
      return 0;
    endfunction

    function void check_share(int port);
      longint qsum_g;
      longint gsum = 0;
      longint excess;
      for (int g = 0; g < class_groups; g++) gsum += cfg_g_quantum[port*class_groups+g];
      for (int g = 0; g < class_groups; g++) begin
        longint share = drr_bytes_port[port] * cfg_g_quantum[port*class_groups+g] / gsum;
        excess = drr_bytes_g[port][g] - share;
        if (excess < 0) excess = -excess;
        excess -= cfg_g_quantum[port*class_groups+g] + MAX_LEN;
        if (excess > fair_worst) fair_worst = excess;
        qsum_g = 0;
        for (int q = g * qpg; q < (g + 1) * qpg; q++)
        if (q != nc_queue) qsum_g += cfg_q_quantum[port*qpp+q];
        for (int q = g * qpg; q < (g + 1) * qpg; q++) begin
          longint qshare;
          if (q == nc_queue || qsum_g == 0) continue;
          qshare = drr_bytes_g[port][g] * cfg_q_quantum[port*qpp+q] / qsum_g;
          excess = drr_bytes_q[port*qpp+q] - qshare;
          if (excess < 0) excess = -excess;
          excess -= cfg_q_quantum[port*qpp+q] + MAX_LEN;
          if (excess > fair_worst) fair_worst = excess;
        end
      end
    endfunction

    function void clear_shares();
      foreach (drr_bytes_q[i]) drr_bytes_q[i] = 0;
      foreach (drr_bytes_port[p]) begin
        drr_bytes_port[p] = 0;
        for (int g = 0; g < class_groups; g++) drr_bytes_g[p][g] = 0;
      end
      fair_worst = -64'sd1000000000;
    endfunction

    // ========================================================================
    // End of test
    // ========================================================================
    function int backlog();
      int sum = 0;
      foreach (queues[i]) for (int k = 0; k < queues[i].size(); k++) if (!queues[i][k].maybe) sum++;
      foreach (port_cur[p]) if (port_cur[p] != null) sum++;
      return sum + pend.size() + (granting != null);
    endfunction

    function void final_checks(bit expect_empty);
      if (expect_empty) begin
        if (app_watch && app_wait.size() != 0)
          error($sformatf(
                "%0d stored packets never appended, first %s", app_wait.size(), app_wait[0].show()
                ));
        settle_maybes();
        if (copies_hi != 0) error($sformatf("%0d copy entries still held at the end", copies_hi));
        if (backlog() != 0)
          error($sformatf("%0d packets still in the model at the end", backlog()));
        if (in_use != 0) error($sformatf("%0d cells still referenced at the end", in_use));
        foreach (used[g])
        if (used[g] != 0) error($sformatf("ingress group %0d holds %0d cells", g, used[g]));
        foreach (qused[i])
        if (qused[i] != 0) error($sformatf("queue %0d holds %0d cells", i, qused[i]));
      end
    endfunction

    function void print_stats(string name);
      $display(
          "%s: requests %0d, malformed %0d, admitted %0d, drops %0d (lossless %0d), in-between %0d",
          name, n_enq, n_malformed, n_admitted, n_drops, n_lossless_drops, n_in_between);
      $display("%s: grant beats %0d, deq cells %0d, deq packets %0d, marks %0d, peak cells %0d",
               name, n_grant_beats, n_deq_cells, n_deq_pkts, n_marks, in_use_max);
      if (app_watch)
        $display(
            "%s: appends checked for %0d packets, %0d copies appended after the estimate",
            name,
            n_app_packets,
            n_app_late
        );
      if (n_multicast != 0)
        $display(
            "%s: multicast %0d packets, %0d copies, %0d partly admitted, %0d undecided",
            name,
            n_multicast,
            n_copies,
            n_partial,
            n_maybe
        );
    endfunction

  endclass

endpackage
