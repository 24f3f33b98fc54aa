// ============================================================================
// rp_gls_pfcwd.sv : watchdog probe of the gate-level stand-in
// ============================================================================

module rp_gls_pfcwd;

  wire [7:0] scan_global = 8'hxx;

endmodule
