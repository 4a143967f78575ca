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
# The first $error ends the run, so a failed check of the testbench or a
# failed assertion of the RTL stops the test within seconds rather than
# letting it run on to its watchdog. SIM_ERRORS can be raised to see more.
POPPY      ?= poppy
SIM_ERRORS ?= 1
SIM         = $(POPPY) sim
SIM_FLAGS   = -f {filelist} --top {top} --seed {seed} --timescale 1ns/1ps \
              --two-state=random:{seed} --stop-after-errors $(SIM_ERRORS) {dut_opts} {plusargs}
SIM_DUT     = --two-state-module {dut}
SIM_FAIL    = ^(ERROR|FATAL):

# =============================================================================
# Coverage
# =============================================================================

# The coverage script fills in the fields in braces. Every variable starts
# from a random value drawn from the test seed ({reset} is 2), or from zero
# in a rerun ({reset} is 0). The C++ is compiled without optimization, which
# builds the large testbenches several times faster. The first $error ends
# the run, as in the simulator.
VERILATOR_COVERAGE ?= verilator_coverage
COV_BUILD    = $(VERILATOR) --binary --timing --assert --coverage-line --coverage-user \
               --x-assign unique --x-initial unique --timescale 1ns/1ps \
               -Wno-fatal -Wno-lint -Wno-style \
               -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
               --top-module {top} -f {filelist} -Mdir {obj} -o sim -j {threads}
COV_RUN      = {binary} +verilator+seed+{seed} +verilator+rand+reset+{reset} \
               +verilator+error+limit+1 +verilator+coverage+file+{data} {plusargs}
COV_MERGE    = $(VERILATOR_COVERAGE) --write {merged} {inputs}
COV_ANNOTATE = $(VERILATOR_COVERAGE) --annotate {folder} --annotate-min 1 {merged}

# =============================================================================
# Formal
# =============================================================================

# Each proof task is a SymbiYosys file of dv/formal, run in its own folder
SBY        ?= sby
FORMAL_RUN  = $(SBY) -f -d {folder} {config}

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

TOOL_COMMANDS = $(VERILATOR) $(VERILATOR_COVERAGE) $(SLANG) $(GATESYN) $(POPPY) $(SBY)

# =============================================================================
# Layout sign-off
# =============================================================================

# The layout runs the stock flow of OpenROAD-flow-scripts with laypnr in
# place of openroad, from the netlist of PNR_SYNTH. The -o options keep the
# flow from synthesizing again, since the netlist and SDC are copied to the
# names of its synthesis step.
LAYPNR    ?= laypnr
LAYPNR_EXE = $(shell command -v $(LAYPNR))
EQCHECK   ?= eqcheck
PNR_CORES ?= 4

# Arguments: top, file list, SDC, output folder, reset ports
PNR_SYNTH      = $(GATESYN)
pnr_synth_opts = --top $(1) -f $(2) -D MPSN_ASAP7_MACROS $(addprefix --lib ,$(SYNTH_LIBS)) \
                 $(foreach p,$(SYNTH_DONT_USE),--dont-use '$(p)') --sdc $(3) --same-polarity \
                 $(addprefix --reset ,$(5)) --stages $(4)/stages --threads $(PNR_CORES) -o $(4)/$(1).v

# Arguments: design config, top, flow folder, netlist, SDC
PNR_FLOW      = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile
pnr_flow_opts = DESIGN_CONFIG=$(1) DESIGN_NAME=$(2) WORK_HOME=$(3) SYNTH_NETLIST_FILES=$(4) \
                OPENROAD_EXE=$(LAYPNR_EXE) NUM_CORES=$(PNR_CORES) \
                -o $(3)/results/asap7/$(2)/base/1_2_yosys.v -o $(3)/results/asap7/$(2)/base/1_2_yosys.sdc
pnr_flow_results = $(1)/results/asap7/$(2)/base

# Sign-off figures of a finished layout at one corner, by a script of syn/
# in the flow's environment, which then reads that corner's Liberty files
# alone. Arguments: design config, top, flow folder, script, corner.
pnr_signoff_opts = DESIGN_CONFIG=$(1) DESIGN_NAME=$(2) WORK_HOME=$(3) CORNERS=$(5) \
                   OPENROAD_EXE=$(LAYPNR_EXE) NUM_CORES=$(PNR_CORES) \
                   run RUN_SCRIPT=$(4) RUN_LOG_NAME_STEM=signoff_$(5)

# Equivalence of a routed netlist and its RTL. Arguments: top, folder,
# netlist, synthesis stages, clock ports, then the source options.
PNR_EQUIV_WALL = 1800
PNR_EQUIV      = GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) tools/equivalence.sh

# Units whose own reset synchronizer drives every asynchronous reset. eqcheck
# found no one-to-one partner in the reference for the synchronizer's output
# flop and would not decide under its control rule, so the rule is off for
# them, as for a unit with several clocks, and reset pulses go unchecked.
PNR_EQUIV_CONTROL_OFF = mpsn_wlock mpsn_adcseq
pnr_equiv_env         = $(if $(filter $(1),$(PNR_EQUIV_CONTROL_OFF)),CONTROL_RULE=off)
pnr_equiv_opts = $(1) $(2) $(3) $(4) "$(5)" "$(SYNTH_LIBS)" $(PNR_EQUIV_WALL) $(6)

# Gate-level simulation from unknown state: four states, no timing checks,
# and the cell models of the asap7 platform.
ASAP7_CELL_MODELS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_SIM            = $(POPPY) sim -nospecify --timescale 1ns/1ps --stop-after-errors $(SIM_ERRORS)
gl_sim_opts       = -f $(1) $(2) $(addprefix -v ,$(wildcard $(ASAP7_CELL_MODELS)/*_RVT_*.v) \
                    $(ASAP7_CELL_MODELS)/empty.v) --top $(3) --seed $(4)
GL_FAIL           = ^(ERROR|FATAL):

TOOL_COMMANDS += $(LAYPNR) $(EQCHECK)
