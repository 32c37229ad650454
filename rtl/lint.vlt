// =============================================================================
// lint.vlt : lint waivers, each with its reason
// =============================================================================

`verilator_config

// Macro models leave the BIST port and the read delay pin unmodeled
lint_off -rule UNUSEDSIGNAL -file "*rtl/sram/*"

// Buffer manager sizes that the proofs reduce keep their package names
lint_off -rule VARHIDDEN -file "*rtl/qm/zt_qm_*.sv"
