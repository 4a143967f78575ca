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
$(call build, common_fifo,          $(COMMON),           mpsn_fifo,          Width=8 Depth=5)
$(call build, common_ram_1p,        $(COMMON),           mpsn_ram_1p,        Depth=300 Width=24)
$(call build, common_ram_1r1w,      $(COMMON),           mpsn_ram_1r1w,      Depth=100 Width=40)
$(call build, common_ram_1p_wide,   $(COMMON) $(MODELS), mpsn_ram_1p,        Depth=512 Width=128, MPSN_ASAP7_MACROS)
$(call build, common_ram_1p_narrow, $(COMMON) $(MODELS), mpsn_ram_1p,        Depth=512 Width=40,  MPSN_ASAP7_MACROS)
$(call build, common_ram_1r1w_bank, $(COMMON) $(MODELS), mpsn_ram_1r1w,      Depth=512 Width=80,  MPSN_ASAP7_MACROS)
$(call build, mpsn_node,            rtl/mpsn_node.f,     mpsn_node)

# Black boxes of the elaboration check, with the macros only where used
CLOCK_GATE := mpsn_clock_gate
MACROS     := fakeram_256x128 fakeram_256x64 fakeregfile_128x64
boxes_of    = $(CLOCK_GATE) $(if $(filter MPSN_ASAP7_MACROS,$(BUILD_DEFINES_$(1))),$(MACROS))

# Blocks of full-size synthesis, with their reset ports
SYNTH_BLOCKS           := mpsn_ctrl mpsn_node
SYNTH_RESETS_mpsn_ctrl := rst_ni trst_ni
SYNTH_RESETS_mpsn_node := rst_ni inst_rst_ni

# =============================================================================
# Targets
# =============================================================================

.PHONY: all lint test test-long elab model synth check-tools clean
all: lint test elab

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

test:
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

# Line and branch coverage of the RTL over the CI tests, against 90 %
.PHONY: coverage
coverage:
	$(PYTHON) dv/coverage/run.py --list dv/tests.list --jobs $(JOBS) --target 90 \
	  --exclusions dv/coverage/exclusions.txt --out $(abspath $(BUILD_DIR))/coverage \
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
