// ============================================================================
// tb_pfc_tests.svh : PFC, headroom and pause-storm watchdog tests
// ============================================================================

// ============================================================================
// Dispatch
// ============================================================================
task automatic pfc_tests(input string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
