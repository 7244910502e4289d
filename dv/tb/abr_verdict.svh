// Check helpers and verdict lines of the unit benches, in the form the test runner reads.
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

// CHECKS
// Each bench declares errors, first_error and checks, and cycle where a
// failure is stamped with it. check counts each comparison of the test and
// calls the bench's fail.
`define ABR_CHECK \
  function automatic void check(input bit ok, input string reason); \
    checks++; \
    if (!ok) fail(reason); \
  endfunction

// A failure is recorded and the test runs on, stamped with the cycle count
`define ABR_FAIL_AT_CYCLE \
  function automatic void fail(input string reason); \
    errors++; \
    if (first_error == "") first_error = $sformatf("%s (cycle %0d)", reason, cycle); \
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, reason); \
  endfunction

// A failure is recorded and the test runs on, stamped with the simulation time
`define ABR_FAIL_AT_TIME \
  function automatic void fail(input string reason); \
    errors++; \
    if (first_error == "") first_error = reason; \
    $display("ERROR @%0t: %s", $time, reason); \
  endfunction

// The first failure ends the test
`define ABR_FAIL_AT_ONCE \
  function automatic void fail(input string reason); \
    errors++; \
    if (first_error == "") first_error = reason; \
    `ABR_TEST_FAILED(reason) \
  endfunction

// Checks of the cycle monitors and of the access tasks, which compare in every
// cycle or access whatever the test does, count apart from the test's own.
// A bench with them declares monitor_checks or access_checks.
`define ABR_MONITOR_CHECK \
  function automatic void monitor_check(input bit ok, input string reason); \
    monitor_checks++; \
    if (!ok) fail(reason); \
  endfunction

`define ABR_ACCESS_CHECK \
  function automatic void access_check(input bit ok, input string reason); \
    access_checks++; \
    if (!ok) fail(reason); \
  endfunction

// A hang or a wrong test setup ends the test at once with the first error
`define ABR_ABORT \
  function automatic void abort(input string reason); \
    fail(reason); \
    `ABR_TEST_FAILED(first_error) \
  endfunction

// VERDICT
// A test passes only with no error and at least one check of its own
`define ABR_VERDICT \
  if (errors == 0 && checks > 0) `ABR_TEST_PASSED \
  else `ABR_TEST_FAILED(errors == 0 ? "nothing checked" : first_error)

`endif
