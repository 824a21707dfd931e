// ============================================================================
// crl_tb_cover.vlt
// Coverage counters on the RTL only
// ============================================================================

`verilator_config

// Testbench lines are not counted, which keeps instrumented builds and runs
// close to the plain ones. Covergroups and cover properties stay on.
coverage_off -file "dv/*"
coverage_off -file "formal/*"
coverage_off -file "*/verilated_std.sv"
