// ============================================================================
// rp_sim_stats.sv : simulation counters for power measurements
// ============================================================================

package rp_sim_stats;

  // Cycles with a RAM macro chip enable high, summed over every macro
  longint unsigned ram_enables;

endpackage
