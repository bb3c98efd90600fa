// ============================================================================
// waivers.vlt : Verilator waivers of the four-slot build
// ============================================================================
`verilator_config

// Slot indexes
// The register fields that name a slot keep their four bits with four
// slots, so they select from four-entry vectors with two spare bits, and
// the per-slot status registers zero-extend four slot bits into 16-bit
// fields. These reports do not arise in the 16-slot build.
lint_off -rule WIDTHTRUNC  -file "*rtl/*" -match "Bit extraction of *[3:0] requires 2 bit index, not 4 bits."
lint_off -rule WIDTHEXPAND -file "*rtl/sm_tengine.v" -match "*REPLICATE generates 20 bits."
lint_off -rule WIDTHEXPAND -file "*rtl/sm_sched_form.v" -match "*'sch_pending_q' generates 4 bits."
lint_off -rule IMPURE      -file "*rtl/include/sm_config_reduced.vh"

// Testbench
// Several checkers take 16 slots' worth of signals and see the four slots
// zero-extended. The tests name slots up to 15 in code that this bench
// never runs, since its list holds only tests within slots 0 to 3.
lint_off -rule WIDTHEXPAND -file "*dv/checkers/*" -match "Input port connection*"
lint_off -rule SELRANGE    -file "*dv/tests/*"
