// ============================================================================
// tests_rollback_review.svh : rollback build: review rows, replay slot and corner cases
// ============================================================================

task automatic run_rollback_review_test(string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
