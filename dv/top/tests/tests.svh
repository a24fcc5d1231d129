// ============================================================================
// tests.svh : top-level test registry
// ============================================================================

`include "tests/test_program_pair0.svh"
`include "tests/test_program_all.svh"
`include "tests/test_bitflip.svh"
`include "tests/test_reset_block.svh"
`include "tests/test_reset_pair.svh"
`include "tests/test_mismatch.svh"
`include "tests/test_fill_error.svh"
`include "tests/test_load_beside_record.svh"
`include "tests/tests_extra.svh"
`include "tests/test_ar_fields.svh"
`include "tests/test_ar_contention.svh"
`include "tests/test_apb_reset.svh"
`include "tests/tests_rollback.svh"
`include "tests/tests_rollback_review.svh"
`include "tests/tests_scrub.svh"
`include "tests/tests_compare_records.svh"
`include "tests/test_apb_port.svh"
`include "tests/tests_record_model.svh"
`include "tests/tests_ar_fence.svh"

task automatic run_test(string name);
  bit found;
  found = 1'b1;
  case (name)
    "program_pair0":      test_program_pair0();
    "program_all":        test_program_all();
    "bitflip":            test_bitflip();
    "bitflip_pair0":      test_bitflip_pair0();
    "reset_block":        test_reset_block();
    "reset_pair":         test_reset_pair();
    "mismatch":           test_mismatch();
    "fill_error":         test_fill_error();
    "load_beside_record": test_load_beside_record();
    "ar_fields":          test_ar_fields();
    "ar_contention":      test_ar_contention();
    "apb_reset":          test_apb_reset();
    default:              found = 1'b0;
  endcase

  // Corner, review and target tests
  if (!found) run_extra_test(name, found);
  if (!found) run_rollback_test(name, found);
  if (!found) run_rollback_review_test(name, found);
  if (!found) run_scrub_test(name, found);
  if (!found) run_compare_records_test(name, found);
  if (!found) run_apb_port_test(name, found);
  if (!found) run_record_model_test(name, found);
  if (!found) run_ar_fence_test(name, found);
  if (!found) $fatal(1, "unknown test %s", name);
endtask
