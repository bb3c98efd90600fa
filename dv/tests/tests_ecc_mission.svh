// ============================================================================
// tests_ecc_mission.svh : ECC slots, mission ports, backdoor and registers
// ============================================================================

task automatic run_ecc_mission_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
