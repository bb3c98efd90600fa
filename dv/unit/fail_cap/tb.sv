// ============================================================================
// tb.sv : fail capture and reset sequencer unit benches
// ============================================================================
`timescale 1ns / 1ps

module tb;

  bit fail_cap_done;
  int fail_cap_passed;
  int fail_cap_failed;
  bit reset_done;
  int reset_passed;
  int reset_failed;

  fail_cap_bench u_fail_cap (
      .done        (fail_cap_done),
      .tests_passed(fail_cap_passed),
      .tests_failed(fail_cap_failed)
  );

  reset_ctrl_bench u_reset_ctrl (
      .done        (reset_done),
      .tests_passed(reset_passed),
      .tests_failed(reset_failed)
  );

  initial begin
    wait (fail_cap_done && reset_done);
    $display("%0d passed, %0d failed", fail_cap_passed + reset_passed,
             fail_cap_failed + reset_failed);
    if (fail_cap_failed + reset_failed != 0) $fatal(1, "unit bench failed");
    $finish;
  end

endmodule
