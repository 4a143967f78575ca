# ============================================================================
# Makefile
# Model checking of the replay protocol
# ============================================================================

RUMUR      ?= rumur
CC         ?= cc
CFLAGS     ?= -O2 -mcx16
TIME_LIMIT ?= 300
BUILD      ?= ../../build/protocol

MODELS     := mpsn_msg mpsn_table
RUMUR_OPTS := --deadlock-detection stuck --max-errors 1

.PHONY: all clean $(MODELS)

all: $(MODELS)

# A run passes only when the verifier exits zero within the time limit and
# reports that it found no error.
$(MODELS): %: %.m
	@command -v $(RUMUR) >/dev/null || { echo "$(RUMUR) not found"; exit 1; }
	@mkdir -p $(BUILD)
	$(RUMUR) $(RUMUR_OPTS) --output $(BUILD)/$@.c $<
	$(CC) $(CFLAGS) -o $(BUILD)/$@ $(BUILD)/$@.c -lpthread
	@status=0; timeout $(TIME_LIMIT) $(BUILD)/$@ > $(BUILD)/$@.log 2>&1 || status=$$?; \
	if [ $$status -eq 124 ]; then echo "$@: FAIL, past $(TIME_LIMIT) s"; exit 1; fi; \
	grep -A1 "error trace for" $(BUILD)/$@.log | tail -1; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(BUILD)/$@.log; then \
	  echo "$@: FAIL, see $(BUILD)/$@.log"; exit 1; fi; \
	echo "$@: PASS, $$(grep -E 'states, .* rules fired' $(BUILD)/$@.log | sed 's/^[[:space:]]*//')"

clean:
	rm -rf $(BUILD)
