# =============================================================================
# pdn.tcl : power grid of ihp-sg13g2 with the SRAM macros
# =============================================================================

# -----------------------------------------------------------------------------
# Global connections
# -----------------------------------------------------------------------------

# The SRAM macros name their supplies VDD!, VDDARRAY! and VSS!, which the
# platform's grid leaves unconnected
add_global_connection -net {VDD} -pin_pattern {^VDD$}       -power
add_global_connection -net {VSS} -pin_pattern {^VSS$}       -ground
add_global_connection -net {VDD} -pin_pattern {^VDD!$}      -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$}      -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# -----------------------------------------------------------------------------
# Core grid
# -----------------------------------------------------------------------------

define_pdn_grid -name {core} -voltage_domains {CORE} -pins {TopMetal1 TopMetal2}
add_pdn_ring   -grid {core} -layers {TopMetal1 TopMetal2} -widths {5.0} -spacings {2.0} \
               -core_offsets {4.5}
add_pdn_stripe -grid {core} -layer {Metal1}    -width {0.44} -followpins -extend_to_core_ring
add_pdn_stripe -grid {core} -layer {TopMetal1} -width {2.2}  -pitch {75.6} -offset {13.6} \
               -extend_to_core_ring
add_pdn_stripe -grid {core} -layer {TopMetal2} -width {2.2}  -pitch {75.6} -offset {13.6} \
               -extend_to_core_ring
add_pdn_connect -grid {core} -layers {Metal1 TopMetal1}
add_pdn_connect -grid {core} -layers {TopMetal1 TopMetal2}

# -----------------------------------------------------------------------------
# SRAM grid
# -----------------------------------------------------------------------------

# The supply pins are vertical Metal4 strips and the macros block nothing above
# Metal4, so horizontal Metal5 straps join them to the TopMetal1 stripes
define_pdn_grid -name {sram} -voltage_domains {CORE} -macro -cells {RM_IHPSG13_.*} \
                -halo {2.0 2.0}
add_pdn_stripe  -grid {sram} -layer {Metal5} -width {2.2} -pitch {20.0} -offset {5.0}
add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
