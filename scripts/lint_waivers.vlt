`verilator_config
// ============================================================================
// lint_waivers.vlt
// Lint waivers, each with its reason
// ============================================================================

lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"  // rst_ni is sampled synchronously only by assertion disable iff clauses, which are not hardware
lint_off -rule UNUSEDPARAM -file "*/crl_pkg.sv"  // the shared package holds constants for every unit and build, and a cell linted alone uses few of them
lint_off -rule UNUSEDSIGNAL -file "*/crl_pkg.sv" -match "*function variable*"  // the package width functions take the whole configuration struct and read one or two fields of it
