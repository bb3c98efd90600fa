// ============================================================================
// tests.svh : test dispatcher of the top-level testbench
// ============================================================================
`include "tests_regs.svh"
`include "tests_reset.svh"
`include "tests_mission.svh"
`include "tests_sched.svh"
`include "tests_march.svh"
`include "tests_review.svh"
`include "tests_tap.svh"
`include "tests_tap_trst.svh"
`include "tests_ports.svh"
`include "tests_infield.svh"
`include "tests_repair.svh"
`include "tests_rand.svh"
`include "tests_cov_repair.svh"
`include "tests_cov_infield.svh"
`include "tests_cov.svh"
`include "tests_audit.svh"
`include "tests_pgm_reset.svh"
`include "tests_pgm_core_reset.svh"
`include "tests_ecc_mission.svh"
`include "tests_ecc_march.svh"
`include "tests_ecc_infield.svh"
`include "tests_ecc_sources.svh"
`include "tests_ecc_encfail.svh"
`include "tests_ecc_tap.svh"
`include "tests_ecc_sweep.svh"
`include "tests_rom.svh"
`include "tests_rom_te.svh"
`include "tests_rom_te_hold.svh"
`include "tests_rom_regs.svh"
`include "tests_rom_rand.svh"
`include "tests_tables.svh"
`include "tests_stop.svh"
`include "tests_hold_end_march.svh"
`include "tests_hold_end.svh"

task automatic run_named_test(input string name, output bit found);
  found = 1'b0;
  run_regs_test(name, found);
  if (!found) run_reset_test(name, found);
  if (!found) run_mission_test(name, found);
  if (!found) run_sched_test(name, found);
  if (!found) run_march_test(name, found);
  if (!found) run_review_test(name, found);
  if (!found) run_tap_test(name, found);
  if (!found) run_tap_trst_test(name, found);
  if (!found) run_ports_test(name, found);
  if (!found) run_infield_test(name, found);
  if (!found) run_repair_test(name, found);
  if (!found) run_cov_test(name, found);
  if (!found) run_audit_test(name, found);
  if (!found) run_pgm_reset_test(name, found);
  if (!found) run_pgm_core_reset_test(name, found);
  if (!found) run_ecc_mission_test(name, found);
  if (!found) run_ecc_march_test(name, found);
  if (!found) run_ecc_infield_test(name, found);
  if (!found) run_ecc_sources_test(name, found);
  if (!found) run_ecc_encfail_test(name, found);
  if (!found) run_ecc_tap_test(name, found);
  if (!found) run_ecc_sweep_test(name, found);
  if (!found) run_rom_test(name, found);
  if (!found) run_rom_te_test(name, found);
  if (!found) run_rom_te_hold_test(name, found);
  if (!found) run_rom_regs_test(name, found);
  if (!found) run_rom_rand_test(name, found);
  if (!found) run_tables_test(name, found);
  if (!found) run_stop_test(name, found);
  if (!found) run_hold_end_march_test(name, found);
  if (!found) run_hold_end_test(name, found);
endtask
