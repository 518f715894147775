# Replay protocol models, checked by rumur

BUILD_DIR ?= build
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_DIR := model
MODEL_BUILD := $(BUILD_DIR)/model
MODEL_NAMES := replay_link replay_pipe
MODEL_THREADS ?= 2
MODEL_RUMUR_FLAGS := --threads $(MODEL_THREADS) --pack-state off --colour off
MODEL_CFLAGS := -std=c11 -O2 -mcx16 -pthread

# A model still running after this many seconds has not finished, so it fails
MODEL_TIMEOUT ?= 600

MODEL_CHECKS := $(addprefix model-,$(MODEL_NAMES))

.PHONY: model $(MODEL_CHECKS)

model: $(MODEL_CHECKS)

$(MODEL_BUILD):
	mkdir -p $@

$(MODEL_BUILD)/%.c: $(MODEL_DIR)/%.m | $(MODEL_BUILD)
	@command -v $(RUMUR) >/dev/null || { echo "$(RUMUR) not found (Debian package rumur)" >&2; exit 1; }
	$(RUMUR) $(MODEL_RUMUR_FLAGS) --output $@ $<

$(MODEL_BUILD)/%.verifier: $(MODEL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $<

# Passes only on rumur's own verdict with exit status 0 inside the time limit
$(MODEL_CHECKS): model-%: $(MODEL_BUILD)/%.verifier
	@log=$(MODEL_BUILD)/$*.log; start=$$(date +%s); \
	timeout $(MODEL_TIMEOUT) ./$< > $$log 2>&1; status=$$?; \
	elapsed=$$(( $$(date +%s) - start )); \
	states=$$(grep -m1 -E '^[[:space:]]*[0-9]+ states, ' $$log | sed -E 's/^[[:space:]]+//'); \
	if [ $$status -eq 124 ]; then \
	  echo "model $*: FAILED, no verdict within $(MODEL_TIMEOUT) s (log $$log)"; exit 1; \
	elif [ $$status -ne 0 ] || ! grep -q 'No error found' $$log; then \
	  grep -m3 -E 'failed|violated|error' $$log; \
	  echo "model $*: FAILED, exit status $$status (log $$log)"; exit 1; \
	else \
	  echo "model $*: passed in $$elapsed s, $$states"; \
	fi

.SECONDARY: $(MODEL_NAMES:%=$(MODEL_BUILD)/%.c) $(MODEL_NAMES:%=$(MODEL_BUILD)/%.verifier)
