// ============================================================================
// tests_rollback.svh : rollback build: program runs with forced mismatches, restart, retry limit and resets
// ============================================================================

task automatic run_rollback_test(string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
