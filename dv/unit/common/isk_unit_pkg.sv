// Unit test results
package isk_unit_pkg;

  int passed = 0;
  int failed = 0;

  // Count one check
  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // Print the final line and end the run
  function automatic void report_result(string unit);
    $display("%s: %0d passed, %0d failed", unit, passed, failed);
    if (failed != 0) $fatal(1, "%s: failures", unit);
    $finish;
  endfunction

  // Fail the run from its watchdog, which counts as one more failed check
  function automatic void report_timeout(string unit);
    $display("%s: watchdog expired", unit);
    $display("%s: %0d passed, %0d failed", unit, passed, failed + 1);
    $fatal(1, "%s: timeout", unit);
  endfunction

endpackage
