// ============================================================================
// tests_rollback.svh : rollback build: program runs with forced mismatches, restart, retry limit and resets
// ============================================================================

`include "tests/test_rollback_programs.svh"

task automatic run_rollback_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "rollback_programs":         test_rollback_programs();
    "rollback_programs_bitflip": test_rollback_programs_bitflip();
    default:                     found = 1'b0;
  endcase
endtask
