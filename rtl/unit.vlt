// =============================================================================
// unit.vlt : lint waivers for a unit linted without the top level
// =============================================================================

`verilator_config

// Shared sizes and types serve the other units, which are not read here
lint_off -rule UNUSEDPARAM -file "*rtl/zt_pkg.sv"
