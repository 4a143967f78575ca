# =============================================================================
# config.mk : OpenROAD-flow-scripts settings for the asap7 platform
# =============================================================================

# DESIGN_NAME (mpsn_ctrl or mpsn_node) and SYNTH_NETLIST_FILES, the netlist
# of make synth, are given on the command line.
DESIGN_NAME     ?= mpsn_node
SYN_DIR         := $(dir $(DESIGN_CONFIG))

export PLATFORM        = asap7
export DESIGN_NAME
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE        = $(SYN_DIR)$(DESIGN_NAME).sdc

# =============================================================================
# Corners
# =============================================================================

export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# Memory macros
# =============================================================================

# The sequencer list and completion queue sit in the controller. The macro
# models carry one corner, which serves both.
ifeq ($(DESIGN_NAME),mpsn_ctrl)
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
                          $(PLATFORM_DIR)/lef/fakeram_256x64.lef \
                          $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
                          $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib \
                          $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
endif

# =============================================================================
# Floorplan and placement
# =============================================================================

export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60
