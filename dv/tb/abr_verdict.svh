// Verdict lines of the unit benches, in the form the test runner reads.
`ifndef ABR_VERDICT_SVH
`define ABR_VERDICT_SVH

// PASS AND FAIL LINES
`define ABR_TEST_PASSED \
  begin \
    $display("TEST PASSED %s", test_name); \
    $finish; \
  end

`define ABR_TEST_FAILED(reason) \
  begin \
    $display("TEST FAILED %s: %s", test_name, reason); \
    $fatal(1); \
  end

// VERDICTS
// Benches that count their checks pass only with no error and at least one check
`define ABR_VERDICT \
  if (errors == 0 && checks > 0) `ABR_TEST_PASSED \
  else `ABR_TEST_FAILED(errors == 0 ? "nothing checked" : first_error)

`define ABR_VERDICT_ERRORS \
  if (errors == 0) `ABR_TEST_PASSED \
  else `ABR_TEST_FAILED(first_error)

`endif
