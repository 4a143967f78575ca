# =============================================================================
# tools.mk : Tool commands and options for the Makefile
# =============================================================================

# =============================================================================
# Lint
# =============================================================================

# The option functions take a build name and read its BUILD_LISTS_,
# BUILD_TOP_, BUILD_PARAMS_ and BUILD_DEFINES_ variables from the Makefile.
VERILATOR           ?= verilator
LINT_VERILATOR       = $(VERILATOR) --lint-only -Wall
lint_verilator_opts  = $(addprefix -f ,$(BUILD_LISTS_$(1))) --top-module $(BUILD_TOP_$(1)) \
                       $(addprefix -G,$(BUILD_PARAMS_$(1))) $(addprefix -D,$(BUILD_DEFINES_$(1)))

SLANG           ?= slang
LINT_SLANG       = $(SLANG) -q -Wextra -Werror
lint_slang_opts  = $(addprefix -f ,$(BUILD_LISTS_$(1))) --top $(BUILD_TOP_$(1)) \
                   $(foreach p,$(BUILD_PARAMS_$(1)),-G $(p)) $(addprefix -D,$(BUILD_DEFINES_$(1)))

# =============================================================================
# Elaboration check
# =============================================================================

# Latches, loops, undriven and multiply driven nets are refused. The second
# argument names the black boxes (the clock gate and the memory macros).
GATESYN   ?= gatesyn
ELAB       = $(GATESYN) lint --rules chip --no-latches
elab_opts  = $(addprefix -f ,$(BUILD_LISTS_$(1))) --top $(BUILD_TOP_$(1)) \
             $(foreach p,$(BUILD_PARAMS_$(1)),-G $(p)) $(foreach d,$(BUILD_DEFINES_$(1)),-D $(d)) \
             $(foreach m,$(2),--blackbox $(m))

# =============================================================================
# Simulation
# =============================================================================

# The runner fills in the fields in braces. Every run starts the DUT from a
# random two-state value drawn from the test seed, with assertions on.
POPPY     ?= poppy
SIM        = $(POPPY) sim
SIM_FLAGS  = -f {filelist} --top {top} --seed {seed} --timescale 1ns/1ps \
             --two-state=random:{seed} {dut_opts} {plusargs}
SIM_DUT    = --two-state-module {dut}
SIM_FAIL   = ^(ERROR|FATAL):

# =============================================================================
# Synthesis
# =============================================================================

# Slow corner (SS, 0.63 V, 100 C) of the RVT cells, then the memory macros
ASAP7_LIB_DIR  = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS     = $(addprefix $(ASAP7_LIB_DIR)/, \
                   asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                   asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                   asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                   asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                   asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                   fakeram_256x128.lib \
                   fakeram_256x64.lib \
                   fakeregfile_128x64.lib)
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF*

# Arguments: top, file list, SDC, output folder, defines, reset ports
SYNTH          = $(GATESYN) tools/synth.tcl
synth_opts     = -top $(1) -filelist $(2) -sdc $(3) -out $(4) -define "$(5)" -resets "$(6)" \
                 -libs "$(SYNTH_LIBS)" -dont_use "$(SYNTH_DONT_USE)" -threads $(JOBS)

# =============================================================================
# Commands that the machine image must provide
# =============================================================================

TOOL_COMMANDS = $(VERILATOR) $(SLANG) $(GATESYN) $(POPPY)
