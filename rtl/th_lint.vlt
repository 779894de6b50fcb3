`verilator_config
// =============================================================================
// th_lint.vlt : Verilator lint waivers
// =============================================================================

// The package holds constants for every unit, both builds and the testbench,
// so one build never reads all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/th_pkg.sv"
