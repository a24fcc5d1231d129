// ============================================================================
// tests_rollback.svh : rollback build: program runs with forced mismatches, restart, retry limit and resets
// ============================================================================

`include "tests/test_rollback_programs.svh"
`include "tests/test_rollback_restart.svh"
`include "tests/test_rollback_retry.svh"
`include "tests/test_rollback_resets.svh"
`include "tests/test_rollback_csr.svh"

task automatic run_rollback_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "rollback_programs":             test_rollback_programs();
    "rollback_programs_bitflip":     test_rollback_programs_bitflip();
    "target_restart_120":            test_target_restart_120();
    "target_restart_120_busy":       test_target_restart_120(1'b1);
    "rollback_retry_limit":          test_rollback_retry_limit();
    "rollback_retry_window":         test_rollback_retry_window();
    "rollback_block_reset_drain":    test_rollback_block_reset_drain();
    "rollback_block_reset_restore":  test_rollback_block_reset_restore();
    "rollback_block_reset_held":     test_rollback_block_reset_held();
    "rollback_pair_reset_drain":     test_rollback_pair_reset_drain();
    "rollback_pair_reset_restore":   test_rollback_pair_reset_restore();
    "rollback_pair_reset_held":      test_rollback_pair_reset_held();
    "rollback_csr_restore":          test_rollback_csr_restore();
    default:                         found = 1'b0;
  endcase
endtask
