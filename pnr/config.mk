# ============================================================================
# config.mk : unit layout settings for OpenROAD-flow-scripts
# ============================================================================

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# The caller gives DESIGN_NAME, SYNTH_NETLIST_FILES and SDC_FILE, so every
# unit is laid out from this one file and the synthesis constraints.
export PLATFORM        = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Units whose netlist keeps its modules are linked with them, so that the
# routed netlist keeps them too and each module is proved alone
HIERARCHICAL_UNITS = vmd_force_pipe
export OPENROAD_HIERARCHICAL = $(if $(filter $(DESIGN_NAME),$(HIERARCHICAL_UNITS)),1,0)

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
# Macros named by the RAM wrappers in the small build. The kit gives one
# Liberty view of each, which serves both corners.
MACRO_NAMES = fakeram_256x128 fakeram7_256x256 fakeram7_2048x39 fakeregfile_128x64 \
              fakeregfile_64x64

export ADDITIONAL_LEFS  = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS  = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.55

# ----------------------------------------------------------------------------
# Pins
# ----------------------------------------------------------------------------
# Units carry wide buses to their neighbors, so pins are packed one track apart
# on two layers each way. At the default spacing the small units would be
# sized by their pins rather than by their cells.
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# ----------------------------------------------------------------------------
# Hooks
# ----------------------------------------------------------------------------
export POST_MACRO_PLACE_TCL  = $(dir $(DESIGN_CONFIG))macro_pins.tcl
export POST_CTS_TCL          = $(dir $(DESIGN_CONFIG))hold.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))corners.tcl
