// ============================================================================
// tests_scrub.svh : scrubber build: sweep, findings and meeting points
// ============================================================================

task automatic run_scrub_test(string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
