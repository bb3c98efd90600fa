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

// Unit benches
// The unit testbenches compare narrow register fields with the 32- and
// 64-bit values of their models and fill wide words by replication, relying
// on zero extension and truncation, so width warnings are waived for their
// files only. The RTL that they instantiate keeps every width warning.
lint_off -rule WIDTHEXPAND -file "*dv/unit/*"
lint_off -rule WIDTHTRUNC  -file "*dv/unit/*"

// Task inlining
// The benches are built with task inlining off, because the top-level
// bench otherwise inlines every test into one C++ function that takes
// hours to compile. Test tasks then read and write testbench variables
// from outside their own scope, which Verilator reports as impure. The
// tests check every such write through the design and its models, so
// a scheduling error shows up as a failing test.
lint_off -rule IMPURE -file "*dv/*"

// The same report comes from the static functions of these RTL files, whose
// only outside variables are their own result and locals, which no other
// process reads
lint_off -rule IMPURE -file "*rtl/include/sm_config.vh"
lint_off -rule IMPURE -file "*rtl/sm_addr_gen.v"
lint_off -rule IMPURE -file "*rtl/sm_data_gen.v"
lint_off -rule IMPURE -file "*rtl/sm_regfile.v"
lint_off -rule IMPURE -file "*rtl/sm_repair_fuse.v"

// A testbench argument that matches a C++ word is renamed in the model
lint_off -rule SYMRSVDWORD -file "*dv/*"

// The scheduler bench drives the in-field session request from its session
// task and from its clocked monitor, each with a nonblocking assignment after
// a clk edge, never both in one cycle
lint_off -rule MULTIDRIVEN -file "*dv/unit/sched/tb_sched.sv" -match "*te_sess_req*"

// The collar bench drives the direct-port request from its random traffic
// and from its in-field engine model, each with a nonblocking assignment at
// the falling clk edge, and drops it on a core reset. Only one of them is
// active at a time.
lint_off -rule MULTIDRIVEN -file "*dv/unit/collar/collar_slot_env.sv" -match "*dir_req*"
