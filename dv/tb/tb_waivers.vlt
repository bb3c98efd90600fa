// ============================================================================
// tb_waivers.vlt : testbench waivers for the Verilator build
// ============================================================================
`verilator_config

// Test code
// The tests and the reference models pass register fields and narrow
// constants into 64-bit check arguments and wide data words on purpose,
// relying on zero extension, so width warnings are waived for these files
// only. The RTL and the testbench modules keep every width warning.
lint_off -rule WIDTHEXPAND -file "*dv/tests/*"
lint_off -rule WIDTHTRUNC  -file "*dv/tests/*"
lint_off -rule WIDTHEXPAND -file "*dv/tb/sm_ref*"
lint_off -rule WIDTHTRUNC  -file "*dv/tb/sm_ref*"

// Delays
// Reset edges and the TCK phase are placed with delays held in variables,
// which is intended, so the warning on delays that may be zero is waived for
// the testbench.
lint_off -rule ZERODLY -file "*dv/*"
