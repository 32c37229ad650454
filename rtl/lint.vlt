// =============================================================================
// lint.vlt : lint waivers, each with its reason
// =============================================================================

`verilator_config

// Macro models leave the BIST port and the read delay pin unmodeled
lint_off -rule UNUSEDSIGNAL -file "*rtl/sram/*"

// Sizes of the stream filters and gate lists are shared with units that are
// not built yet
lint_off -rule UNUSEDPARAM -file "*rtl/zt_pkg.sv" -match "*CELL_BYTES*"
lint_off -rule UNUSEDPARAM -file "*rtl/zt_pkg.sv" -match "*CELL_WORDS*"
lint_off -rule UNUSEDPARAM -file "*rtl/zt_pkg.sv" -match "*NUM_STREAMS*"
lint_off -rule UNUSEDPARAM -file "*rtl/zt_pkg.sv" -match "*NUM_SGATES*"
lint_off -rule UNUSEDPARAM -file "*rtl/zt_pkg.sv" -match "*SGCL_DEPTH*"
lint_off -rule UNUSEDPARAM -file "*rtl/zt_pkg.sv" -match "*GCL_DEPTH*"
lint_off -rule UNUSEDPARAM -file "*rtl/zt_pkg.sv" -match "*GCL_IDX_W*"

// PTP message records and the local frame handshake feed the peer-delay
// engines and the servo, which are not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/zt_top.sv" -match "*ptp_rec*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/zt_top.sv" -match "*local_ready*"

// The peer-delay unit is not instantiated in the top level yet, so its
// package constants are unused in a lint of the top
lint_off -rule UNUSEDPARAM -file "*rtl/pdly/zt_pdly_pkg.sv"
// The servo package is read before zt_top instantiates the servo
lint_off -rule UNUSEDPARAM -file "*rtl/servo/zt_servo_pkg.sv"
