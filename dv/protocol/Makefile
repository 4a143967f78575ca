# ============================================================================
# Makefile
# Model checking of the replay protocol
# ============================================================================

RUMUR      ?= rumur
CC         ?= cc
CFLAGS     ?= -O2 -mcx16
TIME_LIMIT ?= 300
BUILD      ?= ../../build/protocol

export RUMUR CC CFLAGS

RUN := bash $(CURDIR)/run_model.sh

# ----------------------------------------------------------------------------
# Configurations with every rule of the specification
# ----------------------------------------------------------------------------

ONE_HOST   := CTRL_RESETS=1 NODE_RESETS=1 H0_REQS=2 H1_REQS=0 LOSSES=2
CTRL_RESET := CTRL_RESETS=1 NODE_RESETS=0 H0_REQS=1 H1_REQS=1 LOSSES=1
NODE_RESET := CTRL_RESETS=0 NODE_RESETS=1 H0_REQS=1 H1_REQS=1 LOSSES=1 BCAST_ON=false
TWO_NODES  := NODES=2 GROUPS=4 CTRL_RESETS=0 NODE_RESETS=0 MAX_REQS=3 H0_REQS=3 H1_REQS=0 \
              H0_UNICAST=false LOSSES=2

CHECKS := table msg_one_host msg_ctrl_reset msg_node_reset msg_two_nodes

MODEL_table          := mpsn_table.m
MODEL_msg_one_host   := mpsn_msg.m
MODEL_msg_ctrl_reset := mpsn_msg.m
MODEL_msg_node_reset := mpsn_msg.m
MODEL_msg_two_nodes  := mpsn_msg.m

SET_msg_one_host     := $(ONE_HOST)
SET_msg_ctrl_reset   := $(CTRL_RESET)
SET_msg_node_reset   := $(NODE_RESET)
SET_msg_two_nodes    := $(TWO_NODES)

# ----------------------------------------------------------------------------
# Model findings, each rule off in turn must give its counterexample
# ----------------------------------------------------------------------------

FINDINGS := m1 m2 m3 m4 m5 m6 m7 m8

MODEL_m1 := mpsn_msg.m
MODEL_m2 := mpsn_msg.m
MODEL_m3 := mpsn_msg.m
MODEL_m4 := mpsn_msg.m
MODEL_m5 := mpsn_msg.m
MODEL_m6 := mpsn_msg.m
MODEL_m7 := mpsn_msg.m
MODEL_m8 := mpsn_table.m

SET_m1 := $(ONE_HOST) FIX_RST_QUAR=false
SET_m2 := $(ONE_HOST) FIX_ACK_CODE=false
SET_m3 := $(ONE_HOST) FIX_TIMEOUT=false FIX_REC_OP=false
SET_m4 := $(TWO_NODES) FIX_BWRAP=false
SET_m5 := $(ONE_HOST) FIX_TIMEOUT=false FIX_DONE_SEQ=false
SET_m6 := $(CTRL_RESET) FIX_REFUSAL=false
SET_m7 := $(ONE_HOST) FIX_SYNC_BUSY=false
SET_m8 := FIX_SEND_END=false

MESSAGE_m1 := late response matched a later phase
MESSAGE_m2 := write reported done but not applied
MESSAGE_m3 := write reported done but not applied
MESSAGE_m4 := write reported done but not applied
MESSAGE_m5 := write reported done but not applied
MESSAGE_m6 := write applied after completion said not applied
MESSAGE_m7 := acknowledgement of an earlier phase matched
MESSAGE_m8 := late response matched a later phase

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

# Runs share the machine one at a time so that their times stay honest.
.NOTPARALLEL:
.PHONY: all checks findings clean $(CHECKS) $(FINDINGS)

all: checks findings

checks: $(CHECKS)

findings: $(FINDINGS)

$(CHECKS):
	@$(RUN) $(MODEL_$@) $@ $(BUILD) $(TIME_LIMIT) pass $(SET_$@)

$(FINDINGS):
	@MESSAGE='$(MESSAGE_$@)' $(RUN) $(MODEL_$@) $@_off $(BUILD) $(TIME_LIMIT) fail $(SET_$@)

clean:
	rm -rf $(BUILD)
