// ============================================================================
// tb_tables.vlt : Verilator waivers of benches on the four-slot tables
// ============================================================================
`verilator_config

// Checkers
// Several checkers take 16 slots' worth of signals and see the four slots
// zero-extended.
lint_off -rule WIDTHEXPAND -file "*dv/checkers/*" -match "Input port connection*"

// Tests
// The tests name slots and ROMs of the delivered table in code that these
// benches never run, since their lists hold only tests that take their
// geometry from the table. Without a ROM row the ROM ports are constant, so
// a wait on a ROM acknowledgement is constant too.
lint_off -rule SELRANGE    -file "*dv/tests/*"
lint_off -rule WAITCONST   -file "*dv/tests/tests_rom_regs.svh"
