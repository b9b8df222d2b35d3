`verilator_config
// Sources without line and branch points, each with its reason

// Testbenches, checkers and monitors are not the design. Their cover properties and covergroups
// are user points, which stay.
coverage_off -file "dv/*"

// The std package that comes with Verilator (process, semaphore, mailbox), which the
// testbenches use
coverage_off -file "*/verilated_std.sv"

// Simulation models of the ASAP7 memory macros, which synthesis keeps as black boxes and
// replaces with the macros themselves
coverage_off -file "rtl/macros/*"
coverage_off -file "rtl/common/chw_sram_model.sv"

// The clock gate wrapper is not instantiated in the design yet (its only use is the per-core
// clock gating listed as later work), so no test reaches it.
coverage_off -file "rtl/common/chw_clock_gate.sv"
