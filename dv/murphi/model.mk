# ----------------------------------------------------------------------------
# model.mk
# Murphi protocol models, run by make model
# ----------------------------------------------------------------------------

MODEL_DIR     := dv/murphi
MODEL_BUILD   := build/murphi
MODEL_SOURCES := $(wildcard $(MODEL_DIR)/*.m)
MODEL_NAMES   := $(basename $(notdir $(MODEL_SOURCES)))
MODEL_TIMEOUT ?= 300
RUMUR         ?= rumur
MODEL_CC      ?= cc

# One thread, so that the run time is that of one core. Deadlock means a
# state with no enabled rule; livelock is left to the liveness properties.
RUMUR_FLAGS   := --threads 1 --deadlock-detection stuck

.PHONY: model $(addprefix model-,$(MODEL_NAMES))

model: $(addprefix model-,$(MODEL_NAMES))
	@test -n "$(MODEL_NAMES)" || { echo "model: no Murphi model in $(MODEL_DIR)"; exit 1; }
	@echo "model: $(words $(MODEL_NAMES)) passed, 0 failed"

$(addprefix model-,$(MODEL_NAMES)): model-%: $(MODEL_DIR)/%.m
	@mkdir -p $(MODEL_BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --output $(MODEL_BUILD)/$*.c $<
	$(MODEL_CC) -O2 -mcx16 -o $(MODEL_BUILD)/$* $(MODEL_BUILD)/$*.c -lpthread
	@start=$$(date +%s); \
	timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$* > $(MODEL_BUILD)/$*.log 2>&1; \
	status=$$?; \
	elapsed=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 124 ]; then \
	  echo "$*: FAIL, ran past $(MODEL_TIMEOUT) s"; exit 1; \
	fi; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $(MODEL_BUILD)/$*.log \
	   || grep -qi 'deadlock\|error(s) found\|violated' $(MODEL_BUILD)/$*.log; then \
	  echo "$*: FAIL, see $(MODEL_BUILD)/$*.log"; \
	  grep -m 3 -i 'failed\|deadlock\|violated\|error' $(MODEL_BUILD)/$*.log; \
	  exit 1; \
	fi; \
	echo "$*: pass, $$(grep -o '[0-9]* states, [0-9]* rules fired' $(MODEL_BUILD)/$*.log), $$elapsed s"
