// ============================================================================
// coverage.vlt : coverage builds count the RTL only
// ============================================================================
`verilator_config

// Line and branch points stay out of the testbenches, which roughly halves
// the generated code of the top-level bench. Cover properties and covergroup
// bins are user points and are kept.
coverage_off -file "dv/*"
