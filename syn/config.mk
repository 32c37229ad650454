# =============================================================================
# config.mk : OpenROAD flow settings for ihp-sg13g2
# =============================================================================

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

SYN_DIR    := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR   := $(abspath $(SYN_DIR)/..)

export PLATFORM            = ihp-sg13g2
export DESIGN_NAME        ?= zt_top
export DESIGN_NICKNAME    ?= $(DESIGN_NAME)

# The flow takes the netlist of synthesis as it is, so the sources are the
# netlist too
export SYNTH_NETLIST_FILES ?= $(REPO_DIR)/build/synth/$(DESIGN_NAME).v
export VERILOG_FILES       ?= $(SYNTH_NETLIST_FILES)
export SDC_FILE            ?= $(SYN_DIR)/$(DESIGN_NAME).sdc

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNERS             = slow fast

# -----------------------------------------------------------------------------
# SRAM macros
# -----------------------------------------------------------------------------

# Every 1P macro that the RAM wrapper can bind. A block without macros sets
# SRAM_MACROS empty.
SRAM_DIR    ?= $(or $(PDK_ROOT),/opt/pdk)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS ?= RM_IHPSG13_1P_2048x64_c2_bm_bist \
               RM_IHPSG13_1P_1024x64_c2_bm_bist \
               RM_IHPSG13_1P_1024x32_c2_bm_bist \
               RM_IHPSG13_1P_1024x16_c2_bm_bist \
               RM_IHPSG13_1P_1024x8_c2_bm_bist  \
               RM_IHPSG13_1P_512x32_c2_bm_bist  \
               RM_IHPSG13_1P_512x16_c2_bm_bist  \
               RM_IHPSG13_1P_512x8_c3_bm_bist   \
               RM_IHPSG13_1P_256x64_c2_bm_bist  \
               RM_IHPSG13_1P_256x32_c2_bm_bist  \
               RM_IHPSG13_1P_256x16_c2_bm_bist  \
               RM_IHPSG13_1P_256x8_c3_bm_bist   \
               RM_IHPSG13_1P_64x64_c2_bm_bist

export ADDITIONAL_LEFS      += $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS       += $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_LIBS      += $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_TYP_LIBS  += $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_SLOW_LIBS += $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS += $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)

# -----------------------------------------------------------------------------
# Floorplan and power grid
# -----------------------------------------------------------------------------

# The power ring of the platform's grid needs a core of at least 100 um on
# each side and 20 um between core and die edge. Blocks that would come out
# smaller set DIE_AREA and CORE_AREA instead of the utilization.
export CORE_UTILIZATION    ?= 40
export CORE_ASPECT_RATIO   ?= 1
export CORE_MARGIN         ?= 20
export PLACE_DENSITY       ?= 0.60

# The 46 macros of the buffer take two thirds of its cell area. It gets a
# larger core, a lower placement density and wider macro halos than the other
# units, to leave room for the routes around the macros and for the hold
# buffers. At 35% the reader lanes near the die edge were congested after
# global routing, and detours of the router cost them up to 6.7 ns of setup
# slack. Hold paths into the SRAM data pins lost 0.26 ns or more between
# global and detailed routing, so hold is repaired to a margin of 0.4 ns.
# Repaired to zero slack, its worst paths lost up to 1.3 ns between global
# routing and sign-off across a core about 7 mm wide, so setup is repaired to a
# margin of 2.0 ns.
ifeq ($(DESIGN_NAME),zt_qm)
export CORE_UTILIZATION    = 30
export PLACE_DENSITY       = 0.45
export MACRO_PLACE_HALO    = 50 50
export HOLD_SLACK_MARGIN   = 0.4
export SETUP_SLACK_MARGIN  = 2.0
endif

# The grid of the platform, with straps for the SRAM supplies
ifneq ($(strip $(SRAM_MACROS)),)
export PDN_TCL             ?= $(SYN_DIR)/pdn.tcl
endif

# Units laid out alone have thousands of ports (zt_corr about 13,000), so pins
# take every track of the edge
export PLACE_PINS_ARGS     ?= -min_distance 1 -min_distance_in_tracks

# The macros of zt_fdb line its left, top and upper right edges, so its pins keep to the free edges
ifeq ($(DESIGN_NAME),zt_fdb)
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks -exclude left:* -exclude top:* \
                             -exclude right:1300-2104
endif

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------

# Port delays refer to the clock pin of one of the unit's registers, so that
# they take the unit's own clock tree (zt_unit.sdc)
export PORT_CLOCK_REFERENCE = 1

export HOLD_SLACK_MARGIN   ?= 0.2
export TNS_END_PERCENT     ?= 100

# -----------------------------------------------------------------------------
# Finishing
# -----------------------------------------------------------------------------

# Decap cells break rule M1.b of the kit's DRC deck, so only fill cells fill
export FILL_CELLS           = sg13g2_fill_1 sg13g2_fill_2
export USE_FILL            ?= 1
