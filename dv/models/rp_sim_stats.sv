// ============================================================================
// rp_sim_stats.sv : simulation counters for power measurements
// ============================================================================

package rp_sim_stats;

  // Cycles with a RAM macro chip enable high, summed over every macro
  // A build small enough to have no macro never updates the count.
  /* verilator lint_off UNUSEDSIGNAL */
  longint unsigned ram_enables;
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
