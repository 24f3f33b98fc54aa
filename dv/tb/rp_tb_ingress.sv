// ============================================================================
// rp_tb_ingress.sv : link peer traffic, XOFF response and PFC frames
// ============================================================================

`timescale 1ns / 1ps

// Counts and times mix int and longint, and widen exactly as written.
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module rp_tb_ingress #(
    parameter int NUM_PORTS = 18,
    parameter int QPP       = 8,
    parameter int PORT_W    = 5,
    parameter int DEST_W    = 32
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   rst_n_next,
    output logic                   s_enq_valid,
    input  logic                   s_enq_ready,
    output logic [           13:0] s_enq_length,
    output logic [     PORT_W-1:0] s_enq_port,
    output logic [            2:0] s_enq_prio,
    output logic [     DEST_W-1:0] s_enq_dest,
    output logic [            3:0] s_enq_queue,
    input  logic [NUM_PORTS*8-1:0] xoff_tx
);

  import rp_tb_pkg::*;
  import rp_tm_model_pkg::*;

  localparam int NUM_PG = NUM_PORTS * 8;
  localparam int HIST = 4096;

  logic   [NUM_PORTS*8-1:0] xoff_hist  [     HIST];
  int                       hist_index;
  logic   [NUM_PORTS*8-1:0] xoff_seen;
  longint                   acc        [NUM_PORTS];
  int                       rr;
  rp_req                    next_req   [NUM_PORTS];

  // ==========================================================================
  // XOFF as seen by the link peers
  // ==========================================================================
  // The peer stops xoff_delay cycles after XOFF rises, so frames sent in
  // between land in headroom. History older than a reset reads as XON.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < HIST; i++) xoff_hist[i] <= '0;
      hist_index <= 0;
    end else begin
      xoff_hist[hist_index] <= xoff_tx;
      hist_index            <= (hist_index + 1) % HIST;
    end
  end

  always_comb begin
    automatic int delay = (xoff_delay >= HIST) ? HIST - 1 : xoff_delay;
    if (delay <= 0) xoff_seen = xoff_tx;
    else xoff_seen = xoff_hist[(hist_index+HIST-delay)%HIST];
  end

  // ==========================================================================
  // Generators
  // ==========================================================================
  function automatic rp_req make_req(int p);
    int len;
    int prio;
    int queue;
    int dport;
    case (gen_len_mode[p])
      LEN_RANDOM: len = rand_range(1, gen_len_max[p]);
      LEN_MIXED:  len = random_len(gen_len_max[p]);
      default:    len = gen_len[p];
    endcase
    if (gen_keep[p] > 0) begin
      // Keep every queue of the span backlogged: feed the shortest one
      int best = -1;
      int best_size = 0;
      dport = (gen_dest_mode[p] == DEST_SAME) ? p : gen_dest[p];
      for (int q = gen_queue[p]; q < gen_queue[p] + gen_queue_span[p]; q++) begin
        int size = model.queues[dport*QPP+q].size() + queued_for(dport * QPP + q);
        if (best < 0 || size < best_size) begin
          best      = q;
          best_size = size;
        end
      end
      if (best_size >= gen_keep[p]) return null;
      case (gen_len_mode[p])
        LEN_RANDOM: len = rand_range(1, gen_len_max[p]);
        LEN_MIXED:  len = random_len(gen_len_max[p]);
        default:    len = gen_len[p];
      endcase
      make_req = new(len, p, gen_prio[p], 32'd1 << dport, best);
      return make_req;
    end
    if (gen_random_pq[p]) begin
      prio  = $urandom % 8;
      queue = $urandom % QPP;
    end else begin
      prio  = gen_prio[p];
      queue = gen_queue[p];
      if (gen_queue_span[p] > 1) begin
        queue = gen_queue[p] + (gen_queue_step[p] % gen_queue_span[p]);
        gen_queue_step[p]++;
      end
    end
    case (gen_dest_mode[p])
      DEST_RANDOM: dport = $urandom % NUM_PORTS;
      DEST_SAME:   dport = p;
      default:     dport = gen_dest[p];
    endcase
    make_req = new(len, p, prio, 32'd1 << dport, queue);
  endfunction

  // Requests for a queue not yet granted
  function automatic int queued_for(int gq);
    int sum = 0;
    for (int i = 0; i < MAX_PG; i++)
    for (int k = 0; k < pending[i].size(); k++)
    if (pending[i][k].queue == gq % QPP && pending[i][k].dest[gq/QPP]) sum++;
    for (int k = 0; k < model.pend.size(); k++)
    if (!model.pend[k].malformed && model.pend[k].gq == gq) sum++;
    if (model.granting != null && model.granting.gq == gq) sum++;
    return sum;
  endfunction

  function automatic int pending_of_port(int p);
    int sum = 0;
    for (int i = 0; i < 8; i++) sum += pending[p*8+i].size();
    return sum;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        acc[p] <= 0;
        next_req[p] = null;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (gen_on[p] && (gen_limit[p] < 0 || gen_count[p] < gen_limit[p]) && pending_of_port(
                p
            ) < gen_depth) begin
          longint next_acc;
          longint cost;
          if (next_req[p] == null) next_req[p] = make_req(p);
          if (next_req[p] == null) continue;

          // Paced: a frame of L bytes takes L + 20 bytes of wire time
          next_acc = acc[p] + gen_rate[p];
          cost     = longint'(next_req[p].len + WIRE_OVERHEAD) * RATE_ONE;
          if (gen_rate[p] < 0 || next_acc >= cost) begin
            if (!xoff_seen[p*8+next_req[p].prio]) begin
              pending[p*8+next_req[p].prio].push_back(next_req[p]);
              gen_count[p]++;
              next_req[p] = null;
            end
            acc[p] <= (gen_rate[p] < 0) ? 0 : next_acc - cost;
          end else begin
            acc[p] <= next_acc;
          end
        end else begin
          acc[p] <= 0;
        end
      end
    end
  end

  // ==========================================================================
  // PFC frames from the link peers
  // ==========================================================================
  // pause_level is pause_rx as the MACs decode the frames. A new frame
  // replaces the running timer, as the pause quanta of 802.1Qbb do, and a
  // negative length is a storm that never ends.
  logic   [NUM_PORTS*8-1:0] pause_level;
  longint                   pause_left  [NUM_PG];
  int                       train_on    [NUM_PG];
  int                       train_off   [NUM_PG];
  int                       train_count [NUM_PG];
  longint                   train_gap   [NUM_PG];

  function automatic void pause_start(int port, int prio, longint cycles);
    pause_left[port*8+prio]  = cycles;
    train_count[port*8+prio] = 0;
  endfunction

  function automatic void pause_stop(int port, int prio);
    pause_left[port*8+prio]  = 0;
    train_count[port*8+prio] = 0;
  endfunction

  // count frames of on_cycles, each followed by off_cycles without pause
  function automatic void pause_train(int port, int prio, int on_cycles, int off_cycles, int count);
    train_on[port*8+prio]    = on_cycles;
    train_off[port*8+prio]   = off_cycles;
    train_count[port*8+prio] = count;
    train_gap[port*8+prio]   = 0;
    pause_left[port*8+prio]  = 0;
  endfunction

  // The timers belong to the peers and run on through a reset of the block,
  // which only holds pause_rx low.
  always @(posedge clk) begin
    for (int i = 0; i < NUM_PG; i++) begin
      if (train_count[i] > 0 && pause_left[i] == 0) begin
        if (train_gap[i] > 0) begin
          train_gap[i]--;
        end else begin
          pause_left[i] = train_on[i];
          train_gap[i]  = train_off[i];
          train_count[i]--;
        end
      end
      pause_level[i] <= rst_n && (pause_left[i] != 0);
      if (pause_left[i] > 0) pause_left[i]--;
    end
  end

  // ==========================================================================
  // s_enq driver
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      s_enq_valid  <= 1'b0;
      s_enq_length <= '0;
      s_enq_port   <= '0;
      s_enq_prio   <= '0;
      s_enq_dest   <= '0;
      s_enq_queue  <= '0;
      rr           <= 0;

      // A request queued during reset is offered in the first cycle after it
      if (rst_n_next && raw_q.size() > 0) begin
        automatic rp_req req = raw_q.pop_front();
        s_enq_valid  <= 1'b1;
        s_enq_length <= req.len[13:0];
        s_enq_port   <= req.port[PORT_W-1:0];
        s_enq_prio   <= req.prio[2:0];
        s_enq_dest   <= req.dest[DEST_W-1:0];
        s_enq_queue  <= req.queue[3:0];
      end
    end else if (!s_enq_valid || s_enq_ready) begin
      automatic rp_req req = null;
      if (raw_q.size() > 0) begin
        req = raw_q.pop_front();
      end else begin
        for (int k = 0; k < NUM_PG; k++) begin
          automatic int i = (rr + k) % NUM_PG;
          if (req == null && pending[i].size() > 0 && !xoff_seen[i]) begin
            req = pending[i].pop_front();
            rr <= (i + 1) % NUM_PG;
          end
        end
      end
      if (req != null) begin
        s_enq_valid  <= 1'b1;
        s_enq_length <= req.len[13:0];
        s_enq_port   <= req.port[PORT_W-1:0];
        s_enq_prio   <= req.prio[2:0];
        s_enq_dest   <= req.dest[DEST_W-1:0];
        s_enq_queue  <= req.queue[3:0];
      end else begin
        s_enq_valid <= 1'b0;
      end
    end
  end

endmodule
