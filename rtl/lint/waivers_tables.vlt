// ============================================================================
// waivers_tables.vlt : lint waivers of the four-slot tables
// ============================================================================
`verilator_config

// Slot indexes
// A slot register keeps its four bits in a four-slot build, so it selects
// from four-entry vectors with two spare bits. The index holds a built slot
// wherever these selects are read: the in-field engine and failure capture
// step over built slots only, a backdoor flag is taken only from a slot in
// test mode, and SLOT_CFG entries of absent slots are not defined in these
// builds. The 16-slot build has none of these reports.
lint_off -rule WIDTHTRUNC -file "*rtl/sm_access.v"   -match "Bit extraction of var[3:0] requires 2 bit index, not 4 bits."
lint_off -rule WIDTHTRUNC -file "*rtl/sm_fail_cap.v" -match "Bit extraction of *[3:0] requires 2 bit index, not 4 bits."
lint_off -rule WIDTHTRUNC -file "*rtl/sm_regfile.v"  -match "Bit extraction of var[3:0] requires 2 bit index, not 4 bits."
lint_off -rule WIDTHTRUNC -file "*rtl/sm_te_word.v"  -match "Bit extraction of var[3:0] requires 2 bit index, not 4 bits."
lint_off -rule WIDTHTRUNC -file "*rtl/sm_tengine.v"  -match "Bit extraction of *[3:0] requires 2 bit index, not 4 bits."
