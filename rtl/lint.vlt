// =============================================================================
// lint.vlt : lint waivers, each with its reason
// =============================================================================

`verilator_config

// Macro models leave the BIST port and the read delay pin unmodeled
lint_off -rule UNUSEDSIGNAL -file "*rtl/sram/*"

// The buffer status reaches the register block on its own branch
lint_off -rule UNUSEDSIGNAL -file "*rtl/zt_top.sv" -match "*qm_stat*"
