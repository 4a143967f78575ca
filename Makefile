# =============================================================================
# Makefile : Lint, tests, elaboration, protocol model and synthesis
# =============================================================================

SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD_DIR ?= build
JOBS      ?= $(shell nproc)
PYTHON    ?= python3
TESTS     ?=

include tools/tools.mk

# =============================================================================
# Builds
# =============================================================================

# One line a build: name, file lists, top, parameter overrides, defines.
# Every build is linted and elaborated, and a missing file list fails it.
build = $(eval BUILDS += $(strip $(1)))$(eval BUILD_LISTS_$(strip $(1)) := $(strip $(2)))$\
        $(eval BUILD_TOP_$(strip $(1)) := $(strip $(3)))$\
        $(eval BUILD_PARAMS_$(strip $(1)) := $(strip $(4)))$\
        $(eval BUILD_DEFINES_$(strip $(1)) := $(strip $(5)))

COMMON := rtl/mpsn_common.f
MODELS := rtl/mpsn_asap7_models.f

$(call build, common_cdc_sync,      $(COMMON),           mpsn_cdc_sync,      Width=3)
$(call build, common_rst_sync,      $(COMMON),           mpsn_rst_sync,      Stages=3)
$(call build, common_cdc_handshake, $(COMMON),           mpsn_cdc_handshake, ReqWidth=40 RspWidth=33)
$(call build, common_cdc_catch,     $(COMMON),           mpsn_cdc_catch,     Stages=3)
$(call build, common_safe_gate,     $(COMMON),           mpsn_safe_gate,     Inputs=3)
$(call build, common_fifo,          $(COMMON),           mpsn_fifo,          Width=8 Depth=5)
$(call build, common_ram_1p,        $(COMMON),           mpsn_ram_1p,        Depth=300 Width=24)
$(call build, common_ram_1r1w,      $(COMMON),           mpsn_ram_1r1w,      Depth=100 Width=40)
$(call build, common_ram_1p_wide,   $(COMMON) $(MODELS), mpsn_ram_1p,        Depth=512 Width=128, MPSN_ASAP7_MACROS)
$(call build, common_ram_1p_narrow, $(COMMON) $(MODELS), mpsn_ram_1p,        Depth=512 Width=40,  MPSN_ASAP7_MACROS)
$(call build, common_ram_1r1w_bank, $(COMMON) $(MODELS), mpsn_ram_1r1w,      Depth=512 Width=80,  MPSN_ASAP7_MACROS)
$(call build, mpsn_node,            rtl/mpsn_node.f,     mpsn_node)
$(call build, mpsn_ctrl,            rtl/mpsn_ctrl.f,     mpsn_ctrl)
$(call build, mpsn_ctrl_notap,      rtl/mpsn_ctrl.f,     mpsn_ctrl,          TapEnable=0)
$(call build, mpsn_ctrl_noseq,      rtl/mpsn_ctrl.f,     mpsn_ctrl,          SeqEnable=0)
$(call build, mpsn_ctrl_nobcast,    rtl/mpsn_ctrl.f,     mpsn_ctrl,          BcastEnable=0)
$(call build, mpsn_wlock,           rtl/mpsn_wlock.f,    mpsn_wlock)
$(call build, mpsn_wlock_ch1,       rtl/mpsn_wlock.f,    mpsn_wlock,         NumChannels=1)
$(call build, mpsn_wlock_ch64,      rtl/mpsn_wlock.f,    mpsn_wlock,         NumChannels=64 AdcW=16)
$(call build, mpsn_wlock_macros,    rtl/mpsn_wlock.f $(MODELS), mpsn_wlock, , MPSN_ASAP7_MACROS)
$(call build, mpsn_lsafe,           rtl/mpsn_lsafe.f,    mpsn_lsafe)
$(call build, mpsn_lsafe_n1,        rtl/mpsn_lsafe.f,    mpsn_lsafe,         NumLasers=1)
$(call build, mpsn_lsafe_n64,       rtl/mpsn_lsafe.f,    mpsn_lsafe,         NumLasers=64 AdcW=16)
$(call build, mpsn_adcseq,          rtl/mpsn_adcseq.f,   mpsn_adcseq)
$(call build, mpsn_adcseq_small,    rtl/mpsn_adcseq.f,   mpsn_adcseq,        NumConv=1 NumChannels=1 NumLasers=1 LockDepth=2)
$(call build, mpsn_adcseq_large,    rtl/mpsn_adcseq.f,   mpsn_adcseq,        NumConv=8 NumChannels=64 NumLasers=64 AdcW=16 MuxW=6)
$(call build, mpsn_adcseq_macros,   rtl/mpsn_adcseq.f $(MODELS), mpsn_adcseq, , MPSN_ASAP7_MACROS)

# Black boxes of the elaboration check, with the macros only where used
CLOCK_GATE := mpsn_clock_gate
MACROS     := fakeram_256x128 fakeram_256x64 fakeregfile_128x64
boxes_of    = $(CLOCK_GATE) $(if $(filter MPSN_ASAP7_MACROS,$(BUILD_DEFINES_$(1))),$(MACROS))

# Blocks of full-size synthesis, with their reset ports
SYNTH_BLOCKS            := mpsn_ctrl mpsn_node mpsn_wlock
SYNTH_RESETS_mpsn_ctrl  := rst_ni trst_ni
SYNTH_RESETS_mpsn_node  := rst_ni inst_rst_ni
SYNTH_RESETS_mpsn_wlock := rst_ni
SYNTH_BLOCKS            += mpsn_lsafe
SYNTH_RESETS_mpsn_lsafe := rst_ni
SYNTH_BLOCKS             += mpsn_adcseq
SYNTH_RESETS_mpsn_adcseq := rst_ni

# =============================================================================
# Targets
# =============================================================================

.PHONY: all lint test test-long elab model synth check-tools clean
all: lint test elab mutants formal coverage

# Fails the build named by the stem if one of its file lists is missing
define check_lists
	@for list in $(BUILD_LISTS_$*); do \
	  if [[ ! -f $$list ]]; then \
	    echo "build $*: file list $$list is missing"; \
	    exit 1; \
	  fi; \
	done
endef

LINT_TARGETS  := $(addprefix lint-,$(BUILDS))
ELAB_TARGETS  := $(addprefix elab-,$(BUILDS))
SYNTH_TARGETS := $(addprefix synth-,$(SYNTH_BLOCKS))
.PHONY: $(LINT_TARGETS) $(ELAB_TARGETS) $(SYNTH_TARGETS)

lint: $(LINT_TARGETS)
	@echo "lint: $(words $(BUILDS)) builds clean"

$(LINT_TARGETS): lint-%:
	$(check_lists)
	$(LINT_VERILATOR) rtl/lint/waivers.vlt $(call lint_verilator_opts,$*)
	$(LINT_SLANG) -f rtl/lint/waivers_slang.f $(call lint_slang_opts,$*)

elab: $(ELAB_TARGETS)
	@echo "elab: $(words $(BUILDS)) builds clean"

$(ELAB_TARGETS): elab-%:
	$(check_lists)
	$(ELAB) $(call elab_opts,$*,$(call boxes_of,$*))

RUN_TESTS = $(PYTHON) dv/run_tests.py --list dv/tests.list --jobs $(JOBS) \
            --sim '$(SIM) $(SIM_FLAGS)' --dut '$(SIM_DUT)' --fail-pattern '$(SIM_FAIL)'

# Packet vectors and the CRC-16 failure mark, recomputed independently
test:
	$(PYTHON) dv/tests/pkt_check.py
	$(RUN_TESTS) --group ci --out $(BUILD_DIR)/test $(TESTS)

test-long:
	$(RUN_TESTS) --group long --out $(BUILD_DIR)/test-long $(TESTS)

# Mutants of the units listed in dv/mutants/enabled.txt, each on a copy
.PHONY: mutants
MUTANTS ?=
mutants:
	$(PYTHON) dv/mutants/run.py --list dv/tests.list --list dv/mutants/tests/tests.list \
	  --jobs $(JOBS) \
	  --sim '$(SIM) $(SIM_FLAGS)' --dut '$(SIM_DUT)' --fail-pattern '$(SIM_FAIL)' \
	  --out $(abspath $(BUILD_DIR))/mutants $(MUTANTS)

# Line and branch coverage of the RTL over the CI tests, against 90 %, and
# the test plan's cover points, each hit or waived. A test may take 1500 s and
# a build 1800 s, because the node testbench takes about 900 s to build when
# the other CI targets share the machine.
.PHONY: coverage
coverage:
	$(PYTHON) dv/coverage/run.py --list dv/tests.list --jobs $(JOBS) --target 90 --timeout 1500 \
	  --build-timeout 1800 \
	  --exclusions dv/coverage/exclusions.txt --out $(abspath $(BUILD_DIR))/coverage \
	  --covers dv/coverage --cover-waivers dv/coverage/cover_waivers.txt \
	  --build '$(COV_BUILD)' --run '$(COV_RUN)' --merge '$(COV_MERGE)' \
	  --annotate '$(COV_ANNOTATE)' $(TESTS)

# Proofs of dv/formal, each in its own folder
.PHONY: formal
PROOFS ?=
formal:
	$(PYTHON) dv/formal/run.py --jobs $(JOBS) --out $(abspath $(BUILD_DIR))/formal \
	  --sby '$(FORMAL_RUN)' $(PROOFS)

model:
	@if [[ ! -f dv/protocol/Makefile ]]; then \
	  echo "model: dv/protocol/Makefile is missing, so no protocol model can run"; \
	  exit 1; \
	fi
	$(MAKE) -C dv/protocol BUILD=$(abspath $(BUILD_DIR))/protocol

synth: $(SYNTH_TARGETS)

$(SYNTH_TARGETS): synth-%:
	@if [[ ! -f rtl/$*.f ]]; then echo "synth: rtl/$*.f is missing"; exit 1; fi
	@if [[ -z "$${FLOW_HOME:-}" ]]; then \
	  echo "synth: FLOW_HOME must name the OpenROAD-flow-scripts flow folder"; \
	  exit 1; \
	fi
	$(SYNTH) $(call synth_opts,$*,rtl/$*.f,syn/$*.sdc,$(BUILD_DIR)/synth/$*,MPSN_ASAP7_MACROS,$(SYNTH_RESETS_$*))

check-tools:
	@for command in $(TOOL_COMMANDS) $(PYTHON); do \
	  if ! command -v $$command > /dev/null; then \
	    echo "check-tools: $$command is not installed"; \
	    exit 1; \
	  fi; \
	done

clean:
	rm -rf $(BUILD_DIR)

# =============================================================================
# Layout sign-off
# =============================================================================

# The node is laid out whole. The controller is past the size that is laid
# out in one run, so its units are laid out one by one from one config and
# one SDC: a ring controller (the four are alike), then the host side.
PNR_DIR    = $(abspath $(BUILD_DIR))/pnr
PNR_CONFIG = $(abspath syn/config.mk)
PNR_UNITS := mpsn_node mpsn_ring_ctrl mpsn_seq mpsn_csr mpsn_error_log mpsn_tap mpsn_apb_slave \
             mpsn_host_router mpsn_timebase mpsn_wlock mpsn_lsafe mpsn_adcseq

# Each corner of the config is signed off in a reading of its own Liberty
# files, so that the timing graph holds every group of the fast-corner cells
PNR_SIGNOFF_CORNERS := WC BC

PNR_LIST_mpsn_node   := rtl/mpsn_node.f
PNR_SDC_mpsn_node    := syn/mpsn_node.sdc
PNR_RESETS_mpsn_node := rst_ni inst_rst_ni
PNR_CLOCKS_mpsn_node := clk_i inst_clk_i
PNR_RESETS_mpsn_tap  := rst_ni trst_ni
PNR_CLOCKS_mpsn_tap  := clk_i tck_i

# The wavelength-lock controller is laid out whole, with its context macros
PNR_LIST_mpsn_wlock  := rtl/mpsn_wlock.f
PNR_SDC_mpsn_wlock   := syn/mpsn_wlock.sdc

# The safety monitor is laid out whole, with its core and reference clocks
PNR_LIST_mpsn_lsafe   := rtl/mpsn_lsafe.f
PNR_SDC_mpsn_lsafe    := syn/mpsn_lsafe.sdc
PNR_RESETS_mpsn_lsafe := rst_ni
PNR_CLOCKS_mpsn_lsafe := clk_i ref_clk_i

# The converter sequencer is laid out whole, with its calibration macros
PNR_LIST_mpsn_adcseq := rtl/mpsn_adcseq.f
PNR_SDC_mpsn_adcseq  := syn/mpsn_adcseq.sdc

# Controller units take the controller's file list, the unit SDC and one clock
pnr_list    = $(or $(PNR_LIST_$(1)),rtl/mpsn_ctrl.f)
pnr_sdc     = $(or $(PNR_SDC_$(1)),syn/mpsn_ctrl_unit.sdc)
pnr_resets  = $(or $(PNR_RESETS_$(1)),rst_ni)
pnr_clocks  = $(or $(PNR_CLOCKS_$(1)),clk_i)
pnr_flow    = $(PNR_DIR)/$(1)/flow
pnr_results = $(call pnr_flow_results,$(call pnr_flow,$(1)),$(1))
pnr_reports = $(call pnr_flow,$(1))/reports/asap7/$(1)/base

PNR_SYNTH_TARGETS  := $(addprefix pnr-synth-,$(PNR_UNITS))
PNR_LAYOUT_TARGETS := $(addprefix pnr-layout-,$(PNR_UNITS))
PNR_EQUIV_TARGETS  := $(addprefix pnr-equiv-,$(PNR_UNITS))
PNR_UNIT_TARGETS   := $(addprefix pnr-unit-,$(PNR_UNITS))
.PHONY: pnr pnr-gl-mpsn_node pnr-gl-routed-mpsn_node \
        $(PNR_SYNTH_TARGETS) $(PNR_LAYOUT_TARGETS) $(PNR_EQUIV_TARGETS) $(PNR_UNIT_TARGETS)

# Every unit, the equivalence of each routed netlist and the netlist tests.
# Run with -k to see every result when one fails.
pnr: $(PNR_UNIT_TARGETS) pnr-gl-mpsn_node pnr-gl-routed-mpsn_node gl-wlock gl-lsafe gl-adcseq
	@for unit in $(PNR_UNITS); do \
	  echo "== $$unit"; \
	  cat $(call pnr_reports,$$unit)/signoff.rpt; \
	done

$(PNR_UNIT_TARGETS): pnr-unit-%: pnr-layout-%
	$(MAKE) --no-print-directory pnr-equiv-$*

$(PNR_SYNTH_TARGETS): pnr-synth-%:
	@if [[ -z "$${FLOW_HOME:-}" ]]; then \
	  echo "pnr: FLOW_HOME must name the OpenROAD-flow-scripts flow folder"; \
	  exit 1; \
	fi
	rm -rf $(PNR_DIR)/$*/synth
	mkdir -p $(PNR_DIR)/$*/synth
	$(PNR_SYNTH) $(call pnr_synth_opts,$*,$(call pnr_list,$*),$(call pnr_sdc,$*),$(PNR_DIR)/$*/synth,$(call pnr_resets,$*)) \
	  2>&1 | tee $(PNR_DIR)/$*/synth/synth.log

# The layout starts anew each time, and fails unless the sign-off script
# finds every figure met
$(PNR_LAYOUT_TARGETS): pnr-layout-%: pnr-synth-%
	@if [[ -z "$(LAYPNR_EXE)" ]]; then echo "pnr: the router is not installed"; exit 1; fi
	rm -rf $(call pnr_flow,$*)
	mkdir -p $(call pnr_results,$*)
	cp $(PNR_DIR)/$*/synth/$*.v $(call pnr_results,$*)/1_2_yosys.v
	cp $(call pnr_sdc,$*) $(call pnr_results,$*)/1_2_yosys.sdc
	$(PNR_FLOW) $(call pnr_flow_opts,$(PNR_CONFIG),$*,$(call pnr_flow,$*),$(PNR_DIR)/$*/synth/$*.v) finish \
	  > $(call pnr_flow,$*)/flow.log 2>&1 || { tail -20 $(call pnr_flow,$*)/flow.log; exit 1; }
	for corner in $(PNR_SIGNOFF_CORNERS); do \
	  $(PNR_FLOW) $(call pnr_signoff_opts,$(PNR_CONFIG),$*,$(call pnr_flow,$*),$(abspath syn/signoff.tcl),$$corner) \
	    > $(call pnr_flow,$*)/signoff_$$corner.log 2>&1 || { tail -20 $(call pnr_flow,$*)/signoff_$$corner.log; exit 1; }; \
	done
	cat $(foreach corner,$(PNR_SIGNOFF_CORNERS),$(call pnr_reports,$*)/signoff_$(corner).rpt) \
	  > $(call pnr_reports,$*)/signoff.rpt
	cat $(call pnr_reports,$*)/signoff.rpt
	@test $$(grep -Ec '^result_[A-Z]+ +pass$$' $(call pnr_reports,$*)/signoff.rpt) -eq $(words $(PNR_SIGNOFF_CORNERS)) \
	  || { echo "pnr $*: sign-off failed"; exit 1; }

$(PNR_EQUIV_TARGETS): pnr-equiv-%:
	$(call pnr_equiv_env,$*) $(PNR_EQUIV) $(call pnr_equiv_opts,$*,$(PNR_DIR)/$*/equiv,$(call pnr_results,$*)/6_final.v,$(PNR_DIR)/$*/synth/stages,$(call pnr_clocks,$*),-f $(call pnr_list,$*) -D MPSN_ASAP7_MACROS)

# The node test of dv/unit/node_gl on the synthesized and on the routed
# netlist, from unknown state
define gl_run
	mkdir -p $(PNR_DIR)/mpsn_node/$(2)
	$(GL_SIM) $(call gl_sim_opts,dv/unit/node_gl/files.f,$(1),mpsn_node_gl_tb,1) \
	  > $(PNR_DIR)/mpsn_node/$(2)/sim.log 2>&1 || { tail -20 $(PNR_DIR)/mpsn_node/$(2)/sim.log; exit 1; }
	@if grep -Eq '$(GL_FAIL)' $(PNR_DIR)/mpsn_node/$(2)/sim.log || \
	    ! grep -q '^TEST PASSED' $(PNR_DIR)/mpsn_node/$(2)/sim.log; then \
	  tail -20 $(PNR_DIR)/mpsn_node/$(2)/sim.log; \
	  echo "$(2): node netlist test failed"; \
	  exit 1; \
	fi
	@echo "$(2): node netlist test passed"
endef

pnr-gl-mpsn_node: pnr-synth-mpsn_node
	$(call gl_run,$(PNR_DIR)/mpsn_node/synth/mpsn_node.v,gl)

pnr-gl-routed-mpsn_node:
	@test -f $(call pnr_results,mpsn_node)/6_final.v || { echo "pnr: run make pnr-layout-mpsn_node first"; exit 1; }
	$(call gl_run,$(call pnr_results,mpsn_node)/6_final.v,gl_routed)

# =============================================================================
# Controller netlist test
# =============================================================================

# A top-level test (dv/unit/ctrl_gl) on the synthesized controller with RTL
# nodes, from unknown state. It is not part of CI.
GL_CTRL_DIR   = $(abspath $(BUILD_DIR))/gl/mpsn_ctrl
GL_CTRL_TEST ?= directed
GL_CTRL_LOG   = $(GL_CTRL_DIR)/$(GL_CTRL_TEST).log
.PHONY: gl-ctrl

gl-ctrl: synth-mpsn_ctrl
	mkdir -p $(GL_CTRL_DIR)
	$(GL_SIM) $(call gl_sim_opts,dv/unit/ctrl_gl/files.f,$(BUILD_DIR)/synth/mpsn_ctrl/mpsn_ctrl.v,mpsn_ctrl_gl_tb,1) \
	  +TEST=$(GL_CTRL_TEST) > $(GL_CTRL_LOG) 2>&1 || { tail -20 $(GL_CTRL_LOG); exit 1; }
	@if grep -Eq '$(GL_FAIL)' $(GL_CTRL_LOG) || ! grep -q '^TEST PASSED' $(GL_CTRL_LOG); then \
	  tail -20 $(GL_CTRL_LOG); \
	  echo "gl-ctrl: controller netlist test $(GL_CTRL_TEST) failed"; \
	  exit 1; \
	fi
	@grep '^NOTE    control outputs' $(GL_CTRL_LOG)
	@echo "gl-ctrl: controller netlist test $(GL_CTRL_TEST) passed"

# =============================================================================
# Wavelength-lock netlist test
# =============================================================================

# A top-level test (dv/wlock/gl) on the synthesized wavelength-lock controller,
# from unknown state. It is not part of CI.
GL_WLOCK_DIR   = $(abspath $(BUILD_DIR))/gl/mpsn_wlock
GL_WLOCK_TEST ?= enable_lock
GL_WLOCK_LOG   = $(GL_WLOCK_DIR)/$(GL_WLOCK_TEST).log
GL_WLOCK_KNOWN = ^NOTE    control outputs checked on [1-9][0-9]* cycles after reset, unknown on 0$$
.PHONY: gl-wlock

gl-wlock: synth-mpsn_wlock
	mkdir -p $(GL_WLOCK_DIR)
	$(GL_SIM) $(call gl_sim_opts,dv/wlock/gl/files.f,$(BUILD_DIR)/synth/mpsn_wlock/mpsn_wlock.v,mpsn_wlock_gl_tb,1) \
	  +TEST=$(GL_WLOCK_TEST) > $(GL_WLOCK_LOG) 2>&1 || { tail -20 $(GL_WLOCK_LOG); exit 1; }
	@if grep -Eq '$(GL_FAIL)' $(GL_WLOCK_LOG) || ! grep -q '^TEST PASSED' $(GL_WLOCK_LOG) || \
	    ! grep -q '$(GL_WLOCK_KNOWN)' $(GL_WLOCK_LOG); then \
	  tail -20 $(GL_WLOCK_LOG); \
	  echo "gl-wlock: wavelength-lock netlist test $(GL_WLOCK_TEST) failed"; \
	  exit 1; \
	fi
	@grep '^NOTE    \(control\|data\) outputs' $(GL_WLOCK_LOG)
	@echo "gl-wlock: wavelength-lock netlist test $(GL_WLOCK_TEST) passed"

# =============================================================================
# Safety monitor netlist test
# =============================================================================

# A directed test (dv/lsafe/gl) on the synthesized safety monitor, from
# unknown state. It is not part of CI.
GL_LSAFE_DIR   = $(abspath $(BUILD_DIR))/gl/mpsn_lsafe
GL_LSAFE_LOG   = $(GL_LSAFE_DIR)/directed.log
GL_LSAFE_KNOWN = ^NOTE    control outputs checked on [1-9][0-9]* cycles after reset, unknown on 0$$
.PHONY: gl-lsafe

gl-lsafe: synth-mpsn_lsafe
	mkdir -p $(GL_LSAFE_DIR)
	$(GL_SIM) $(call gl_sim_opts,dv/lsafe/gl/files.f,$(BUILD_DIR)/synth/mpsn_lsafe/mpsn_lsafe.v,mpsn_lsafe_gl_tb,1) \
	  > $(GL_LSAFE_LOG) 2>&1 || { tail -20 $(GL_LSAFE_LOG); exit 1; }
	@if grep -Eq '$(GL_FAIL)' $(GL_LSAFE_LOG) || ! grep -q '^TEST PASSED' $(GL_LSAFE_LOG) || \
	    ! grep -q '$(GL_LSAFE_KNOWN)' $(GL_LSAFE_LOG); then \
	  tail -20 $(GL_LSAFE_LOG); \
	  echo "gl-lsafe: safety monitor netlist test failed"; \
	  exit 1; \
	fi
	@grep '^NOTE    control outputs' $(GL_LSAFE_LOG)
	@echo "gl-lsafe: safety monitor netlist test passed"

# =============================================================================
# Converter sequencer netlist test
# =============================================================================

# A directed test (dv/adcseq/gl) on the synthesized converter sequencer, from
# unknown state. It is not part of CI.
GL_ADCSEQ_DIR   = $(abspath $(BUILD_DIR))/gl/mpsn_adcseq
GL_ADCSEQ_LOG   = $(GL_ADCSEQ_DIR)/directed.log
GL_ADCSEQ_KNOWN = ^NOTE    control outputs checked on [1-9][0-9]* cycles after reset, unknown on 0$$
.PHONY: gl-adcseq

gl-adcseq: synth-mpsn_adcseq
	mkdir -p $(GL_ADCSEQ_DIR)
	$(GL_SIM) $(call gl_sim_opts,dv/adcseq/gl/files.f,$(BUILD_DIR)/synth/mpsn_adcseq/mpsn_adcseq.v,mpsn_adcseq_gl_tb,1) \
	  > $(GL_ADCSEQ_LOG) 2>&1 || { tail -20 $(GL_ADCSEQ_LOG); exit 1; }
	@if grep -Eq '$(GL_FAIL)' $(GL_ADCSEQ_LOG) || ! grep -q '^TEST PASSED' $(GL_ADCSEQ_LOG) || \
	    ! grep -q '$(GL_ADCSEQ_KNOWN)' $(GL_ADCSEQ_LOG); then \
	  tail -20 $(GL_ADCSEQ_LOG); \
	  echo "gl-adcseq: converter sequencer netlist test failed"; \
	  exit 1; \
	fi
	@grep '^NOTE    control outputs' $(GL_ADCSEQ_LOG)
	@echo "gl-adcseq: converter sequencer netlist test passed"
