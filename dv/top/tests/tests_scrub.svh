// ============================================================================
// tests_scrub.svh : scrubber build: sweep, findings and meeting points
// ============================================================================

`include "tests/test_scrub_model.svh"
`include "tests/test_scrub_sweep_busy.svh"
`include "tests/test_scrub_findings.svh"
`include "tests/test_scrub_same_set.svh"
`include "tests/test_scrub_reset.svh"
`include "tests/test_scrub_matrix.svh"
`include "tests/test_scrub_golden.svh"

task automatic run_scrub_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "scrub_sweep_busy":    test_scrub_sweep_busy();
    "scrub_findings":      test_scrub_findings();
    "scrub_same_set":      test_scrub_same_set();
    "scrub_reset":         test_scrub_reset();
    "scrub_golden_single": test_scrub_golden_single();
    "scrub_golden_double": test_scrub_golden_double();
    "scrub_golden_race":   test_scrub_golden_race();
    "scrub_restart":       test_scrub_restart();
    "scrub_bitflip":       test_scrub_bitflip();
    "scrub_hit_latency":   test_scrub_hit_latency();
    default:               found = 1'b0;
  endcase
  if (found && corner_probe_errors != 0) begin
    foreach (corner_probe_notes[i]) $display("monitor: %s", corner_probe_notes[i]);
    fail($sformatf("%0d bus or fetch events did not match the probe", corner_probe_errors));
  end
endtask
