# MODEL CHECKING
# Each Murphi model in formal/model is translated by rumur, compiled and
# run. A model passes only when its checker ends with "No error found"
# within five minutes.
MODEL_DIR     := formal/model
MODEL_BUILD   := $(BUILD)/model
MODELS        := twt_pairing twt_pipeline
MODEL_THREADS ?= 2
MODEL_LIMIT   ?= 300
RUMUR         ?= rumur
MODEL_CC      ?= cc

.PHONY: model model-counterexamples $(addprefix model-,$(MODELS))

model: $(addprefix model-,$(MODELS))

$(addprefix $(MODEL_BUILD)/,$(addsuffix .c,$(MODELS))): $(MODEL_BUILD)/%.c: $(MODEL_DIR)/%.m
	@mkdir -p $(MODEL_BUILD)
	@command -v $(RUMUR) >/dev/null || { echo "model: $(RUMUR) not found (apt package rumur)"; exit 1; }
	$(RUMUR) --threads $(MODEL_THREADS) --pack-state off --output $@ $<

$(addprefix $(MODEL_BUILD)/,$(MODELS)): $(MODEL_BUILD)/%: $(MODEL_BUILD)/%.c
	$(MODEL_CC) -std=gnu11 -O2 -mcx16 -o $@ $< -lpthread

$(addprefix model-,$(MODELS)): model-%: $(MODEL_BUILD)/%
	@echo "model $*: running, limit $(MODEL_LIMIT) s"
	@start=$$(date +%s); \
	timeout $(MODEL_LIMIT) $< > $(MODEL_BUILD)/$*.log 2>&1; rc=$$?; \
	end=$$(date +%s); \
	grep -A2 "^State Space Explored" $(MODEL_BUILD)/$*.log | grep states | sed 's/^[[:space:]]*/model $*: /'; \
	echo "model $*: $$((end - start)) s wall"; \
	if [ $$rc -eq 124 ]; then echo "model $*: FAIL, past $(MODEL_LIMIT) s"; exit 1; fi; \
	if [ $$rc -ne 0 ] || ! grep -q "No error found" $(MODEL_BUILD)/$*.log; then \
	  grep -A3 "error trace for" $(MODEL_BUILD)/$*.log; \
	  echo "model $*: FAIL, see $(MODEL_BUILD)/$*.log"; exit 1; fi; \
	echo "model $*: PASS"

# Each counterexample of the notes is found again in a changed copy.
model-counterexamples:
	BUILD=$(BUILD) MODEL_LIMIT=$(MODEL_LIMIT) MODEL_THREADS=$(MODEL_THREADS) $(PYTHON) $(MODEL_DIR)/counterexamples.py
