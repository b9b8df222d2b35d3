`verilator_config
// Lint waivers, each with its reason

// The package holds the constants, types and functions of every unit, and a
// build or a unit top leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/common/chw_pkg.sv"

// route_dest takes a whole route for readability at the call site and reads
// only its id field.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/chw_pkg.sv" -match "*route*"

// The top slice of a macro wider than the stored word leaves pad bits of the
// read data unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/chw_ram_*.sv" -match "*_padded*"
