# =============================================================================
# config.mk : OpenROAD-flow-scripts settings for the asap7 platform
# =============================================================================

# DESIGN_NAME (a block, or a unit of the controller) and SYNTH_NETLIST_FILES,
# its netlist, are given on the command line. The units share one SDC.
DESIGN_NAME     ?= mpsn_node
SYN_DIR         := $(dir $(DESIGN_CONFIG))
OWN_SDC_DESIGNS := mpsn_ctrl mpsn_node mpsn_wlock mpsn_lsafe mpsn_adcseq

export PLATFORM        = asap7
export DESIGN_NAME
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE        = $(SYN_DIR)$(if $(filter $(OWN_SDC_DESIGNS),$(DESIGN_NAME)),$(DESIGN_NAME),mpsn_ctrl_unit).sdc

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

# The sequencer list and completion queue and the completion buffer of the
# APB slave sit in the controller, the channel contexts in the
# wavelength-lock controller and the calibration table in the converter
# sequencer. The macro models carry one corner, which serves both. The node
# and the safety monitor hold no macros.
ifeq ($(filter mpsn_node mpsn_lsafe,$(DESIGN_NAME)),)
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

# The sequencer unit places its macros by script, on a die with room for
# four list RAMs along the side edges
ifeq ($(DESIGN_NAME),mpsn_seq)
export CORE_UTILIZATION    = 25
export MACRO_PLACEMENT_TCL = $(SYN_DIR)mpsn_seq_macros.tcl
endif

# The host router is a crossbar of wide ports, so its 2,501 pins set the die
ifeq ($(DESIGN_NAME),mpsn_host_router)
export CORE_UTILIZATION = 5
endif

# The APB slave holds one register-file macro beside a few thousand cells, and
# at the default density the router left shorts at the macro's pin edge
ifeq ($(DESIGN_NAME),mpsn_apb_slave)
export CORE_UTILIZATION = 20
export MACRO_PLACE_HALO = 5 5
endif

# The wavelength-lock controller places the eight register files of its
# channel contexts by script along the bottom and top edges
ifeq ($(DESIGN_NAME),mpsn_wlock)
export CORE_UTILIZATION    = 30
export MACRO_PLACEMENT_TCL = $(SYN_DIR)mpsn_wlock_macros.tcl
endif

# The converter sequencer's calibration table is two register files, placed
# along the die edges by the wavelength-lock controller's script
ifeq ($(DESIGN_NAME),mpsn_adcseq)
export CORE_UTILIZATION    = 30
export MACRO_PLACEMENT_TCL = $(SYN_DIR)mpsn_wlock_macros.tcl
endif
