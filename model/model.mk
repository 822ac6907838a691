# =============================================================================
# model.mk : Murphi models checked with rumur
# =============================================================================

RUMUR        ?= rumur
MODEL_DIR    := $(BUILD_DIR)/model
MODEL_SRCS   := $(wildcard model/*.m)
MODEL_NAMES  := $(patsubst model/%.m,%,$(MODEL_SRCS))
MODEL_LIMIT  := 300
MODEL_JOBS   := 2

# -----------------------------------------------------------------------------
# Each model is translated, compiled and run on its own. A run that finds an
# error, runs past five minutes or does not report a clean result fails.
# -----------------------------------------------------------------------------
.PHONY: $(addprefix model-,$(MODEL_NAMES))

model: $(addprefix model-,$(MODEL_NAMES))
	@test -n "$(MODEL_NAMES)" || { echo "model: no model found in model/" >&2; exit 1; }
	@echo "model: $(MODEL_NAMES) passed"

$(addprefix model-,$(MODEL_NAMES)): model-%: model/%.m
	@mkdir -p $(MODEL_DIR)
	$(RUMUR) --threads $(MODEL_JOBS) --output $(MODEL_DIR)/$*.c $<
	cc -std=gnu11 -O2 -mcx16 -o $(MODEL_DIR)/$* $(MODEL_DIR)/$*.c -lpthread
	@status=0; \
	timeout $(MODEL_LIMIT) $(MODEL_DIR)/$* > $(MODEL_DIR)/$*.log 2>&1 || status=$$?; \
	if [ $$status -eq 124 ]; then \
	  echo "model: $* ran past $(MODEL_LIMIT) s" >&2; exit 1; \
	fi; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(MODEL_DIR)/$*.log; then \
	  tail -n 60 $(MODEL_DIR)/$*.log >&2; \
	  echo "model: $* failed, log in $(MODEL_DIR)/$*.log" >&2; exit 1; \
	fi; \
	grep -A2 "State Space Explored" $(MODEL_DIR)/$*.log | tail -n 1
