// =============================================================================
// lint.vlt : lint waivers, each with its reason
// =============================================================================

`verilator_config

// Macro models leave the BIST port and the read delay pin unmodeled
lint_off -rule UNUSEDSIGNAL -file "*rtl/sram/*"

// Sizes of the stream filters, gate lists and two-step table are shared with
// units that are not built yet
lint_off -rule UNUSEDPARAM -file "*rtl/zt_pkg.sv" -match "*CELL_BYTES*"
lint_off -rule UNUSEDPARAM -file "*rtl/zt_pkg.sv" -match "*CELL_WORDS*"
lint_off -rule UNUSEDPARAM -file "*rtl/zt_pkg.sv" -match "*NUM_STREAMS*"
lint_off -rule UNUSEDPARAM -file "*rtl/zt_pkg.sv" -match "*NUM_SGATES*"
lint_off -rule UNUSEDPARAM -file "*rtl/zt_pkg.sv" -match "*SGCL_DEPTH*"
lint_off -rule UNUSEDPARAM -file "*rtl/zt_pkg.sv" -match "*GCL_DEPTH*"
lint_off -rule UNUSEDPARAM -file "*rtl/zt_pkg.sv" -match "*GCL_IDX_W*"
lint_off -rule UNUSEDPARAM -file "*rtl/zt_pkg.sv" -match "*TS_ENTRIES*"

// PTP message records and the local frame handshake feed the peer-delay
// engines and the servo, which are not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/zt_top.sv" -match "*ptp_rec*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/zt_top.sv" -match "*local_ready*"

// The gate control register window and interrupt reach zt_csr once it
// forwards unit windows
lint_off -rule UNUSEDSIGNAL -file "*rtl/zt_top.sv" -match "*gcl_reg_rsp*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/zt_top.sv" -match "*gcl_irq*"
