// ============================================================================
// tests_ecc_infield.svh : ECC slots, in-field runs on ECC slots
// ============================================================================

task automatic run_ecc_infield_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
