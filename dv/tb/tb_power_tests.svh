// ============================================================================
// tb_power_tests.svh : power proxy and backlogged line-rate tests
// ============================================================================

// ============================================================================
// Dispatch
// ============================================================================
task automatic power_tests(input string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
