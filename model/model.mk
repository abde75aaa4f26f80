MODEL_BUILD ?= build/model
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS ?= -std=c11 -O2 -mcx16

MODEL_NAMES := bounds_protocol hiz_pipeline sb_pipeline
MODEL_BINS := $(MODEL_NAMES:%=$(MODEL_BUILD)/%)

.PHONY: model model-tools

model-tools:
	@command -v $(RUMUR) >/dev/null 2>&1 || { \
	  echo "model: rumur is not installed (apt-get install rumur)" >&2; exit 1; }

$(MODEL_BUILD)/%.c: model/%.m | model-tools
	@mkdir -p $(MODEL_BUILD)
	$(RUMUR) --quiet --deadlock-detection stuck --threads $(MODEL_THREADS) --output $@ $<

$(MODEL_BINS): $(MODEL_BUILD)/%: $(MODEL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# A model fails on an error, a timeout or a missing summary.
model: model-tools $(MODEL_BINS)
	@status=0; \
	for name in $(MODEL_NAMES); do \
	  log=$(MODEL_BUILD)/$$name.log; \
	  start=$$(date +%s); \
	  timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$$name > $$log 2>&1; \
	  rc=$$?; \
	  elapsed=$$(( $$(date +%s) - start )); \
	  explored=$$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' $$log | tail -n 1 | sed -e 's/^[[:space:]]*//' -e 's/\.$$//'); \
	  if [ $$rc -eq 0 ] && grep -q 'No error found' $$log && [ -n "$$explored" ]; then \
	    echo "model $$name: pass, $$explored, wall $${elapsed}s"; \
	  elif [ $$rc -eq 124 ]; then \
	    echo "model $$name: FAIL, no result within $(MODEL_TIMEOUT)s (see $$log)"; status=1; \
	  else \
	    echo "model $$name: FAIL (see $$log)"; \
	    grep -A2 'error trace for the error' $$log | tail -n 1; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
