// ============================================================================
// tests_ecc_march.svh : ECC slots, raw and encoder-path March runs
// ============================================================================

task automatic run_ecc_march_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
