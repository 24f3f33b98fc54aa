// ============================================================================
// rp_tb_pkg.sv : testbench knobs, traffic profiles and shared state
// ============================================================================

package rp_tb_pkg;

  import rp_tm_model_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int MAX_PORTS = 32;
  localparam int MAX_PG = MAX_PORTS * 8;
  localparam int RATE_ONE = 65536;
  localparam int CLOCK_MHZ = 384;
  localparam int WIRE_OVERHEAD = 20;

  // ==========================================================================
  // Requests
  // ==========================================================================
  class rp_req;
    int        len;
    int        port;
    int        prio;
    bit [31:0] dest;
    int        queue;
    function new(int len, int port, int prio, bit [31:0] dest, int queue_index);
      this.len   = len;
      this.port  = port;
      this.prio  = prio;
      this.dest  = dest;
      this.queue = queue_index;
    endfunction
  endclass

  typedef enum int {
    LEN_FIXED,
    LEN_RANDOM,
    LEN_MIXED
  } len_mode_e;

  typedef enum int {
    DEST_FIXED,
    DEST_SAME,
    DEST_RANDOM
  } dest_mode_e;

  // ==========================================================================
  // Shared state
  // ==========================================================================
  rp_tm_model model;
  longint cycle;

  // Traffic generator per ingress port
  bit gen_on[MAX_PORTS];
  longint gen_rate[MAX_PORTS];
  len_mode_e gen_len_mode[MAX_PORTS];
  int gen_len[MAX_PORTS];
  int gen_len_max[MAX_PORTS];
  dest_mode_e gen_dest_mode[MAX_PORTS];
  int gen_dest[MAX_PORTS];
  int gen_prio[MAX_PORTS];
  int gen_queue[MAX_PORTS];
  bit gen_random_pq[MAX_PORTS];
  int gen_queue_span[MAX_PORTS];
  int gen_queue_step[MAX_PORTS];
  longint gen_limit[MAX_PORTS];
  int gen_keep[MAX_PORTS];
  longint gen_count[MAX_PORTS];
  int gen_depth;

  // Pending requests per ingress port and priority, and raw requests
  rp_req pending[MAX_PG][$];
  rp_req raw_q[$];

  // Backpressure in percent of cycles with ready low
  int grant_bp;
  int deq_bp;

  // MACs
  longint mac_rate[MAX_PORTS];
  bit mac_unlimited[MAX_PORTS];
  int xoff_delay;
  longint mac_wire_bytes[MAX_PORTS];
  longint mac_cells[MAX_PORTS];
  int mac_errors;

  // Handshake counters
  longint n_enq_hs;
  longint n_grant_hs;
  longint n_deq_hs;
  int tb_errors;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic longint rate_of_gbps(real gbps);
    real bytes_per_cycle = gbps * 1000.0 / 8.0 / CLOCK_MHZ;
    return longint'(bytes_per_cycle * RATE_ONE);
  endfunction

  function automatic int rand_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic int random_len(int max_len);
    int pick = $urandom % 8;
    if (pick < 3) return rand_range(1, 256);
    if (pick < 5) return rand_range(257, 1600);
    if (pick < 7) return rand_range(1601, max_len);
    return (($urandom % 2) == 1) ? max_len : 64;
  endfunction

  function automatic void tb_error(string msg);
    tb_errors++;
    if (tb_errors <= 20) $display("[%0d] TB ERROR: %s", cycle, msg);
  endfunction

  function automatic void clear_traffic();
    for (int p = 0; p < MAX_PORTS; p++) begin
      gen_on[p]         = 0;
      gen_rate[p]       = 0;
      gen_len_mode[p]   = LEN_FIXED;
      gen_len[p]        = 64;
      gen_len_max[p]    = 9216;
      gen_dest_mode[p]  = DEST_SAME;
      gen_dest[p]       = p;
      gen_prio[p]       = 0;
      gen_queue[p]      = 0;
      gen_random_pq[p]  = 0;
      gen_queue_span[p] = 1;
      gen_queue_step[p] = 0;
      gen_limit[p]      = -1;
      gen_keep[p]       = 0;
      gen_count[p]      = 0;
    end
    gen_depth = 4;
  endfunction

  function automatic void flush_requests();
    foreach (pending[i]) pending[i].delete();
    raw_q.delete();
  endfunction

  function automatic int pending_count();
    int sum = raw_q.size();
    foreach (pending[i]) sum += pending[i].size();
    return sum;
  endfunction

endpackage
