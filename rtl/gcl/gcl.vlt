// =============================================================================
// gcl.vlt : lint waivers of the gate engines linted alone
// =============================================================================

`verilator_config

// The shared package holds the sizes of every unit, and most are not used here
lint_off -rule UNUSEDPARAM -file "*rtl/zt_pkg.sv"
