# Protocol model checks

MODEL_MURPHI_DIR := dv/formal/murphi
MODEL_MURPHI_BUILD := build/murphi
MODEL_MURPHI_NAMES := bzd_protocol bzd_pipeline
MODEL_TIME_LIMIT ?= 300
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS := -std=c11 -O2 -mcx16
MODEL_RUMUR_FLAGS := --pack-state off

.PHONY: model model-murphi

model: model-murphi

# Every model is regenerated, compiled and checked on each call. The checker exits
# non-zero on a failed property, a deadlock or a cover point that was never hit.
model-murphi:
	@command -v $(RUMUR) >/dev/null 2>&1 || { echo "model: $(RUMUR) not found, install the rumur package"; exit 1; }
	@mkdir -p $(MODEL_MURPHI_BUILD)
	@status=0; \
	for name in $(MODEL_MURPHI_NAMES); do \
	  log=$(MODEL_MURPHI_BUILD)/$$name.log; \
	  echo "model: $$name: generating the checker"; \
	  $(RUMUR) $(MODEL_RUMUR_FLAGS) --output $(MODEL_MURPHI_BUILD)/$$name.c $(MODEL_MURPHI_DIR)/$$name.m || \
	    { echo "model: $$name: FAILED, rumur rejected the model"; status=1; continue; }; \
	  echo "model: $$name: compiling"; \
	  $(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_MURPHI_BUILD)/$$name $(MODEL_MURPHI_BUILD)/$$name.c -lpthread || \
	    { echo "model: $$name: FAILED, the checker does not compile"; status=1; continue; }; \
	  echo "model: $$name: checking, log in $$log"; \
	  start=$$(date +%s); \
	  timeout $(MODEL_TIME_LIMIT) $(MODEL_MURPHI_BUILD)/$$name > $$log 2>&1 & pid=$$!; \
	  tick=0; \
	  while kill -0 $$pid 2>/dev/null; do \
	    sleep 1; tick=$$((tick + 1)); \
	    if [ $$((tick % 20)) -eq 0 ]; then \
	      last=$$(grep 'states in the queue' $$log | tail -n 1 | sed 's/.*: //'); \
	      if [ -n "$$last" ]; then echo "model: $$name: $$last"; fi; \
	    fi; \
	  done; \
	  wait $$pid; rc=$$?; \
	  end=$$(date +%s); \
	  grep -E 'error|failed|deadlock|not hit|^[[:space:]]+[0-9]+ states,' $$log | grep -v 'states explored' | \
	    sed "s/^[[:space:]]*/model: $$name: /"; \
	  if [ $$rc -eq 0 ] && grep -q 'No error found' $$log; then \
	    echo "model: $$name: passed in $$((end - start)) s"; \
	  else \
	    if [ $$rc -eq 124 ]; then echo "model: $$name: ran past $(MODEL_TIME_LIMIT) s"; fi; \
	    grep -E '^Startstate|^Rule .* fired' $$log | sed "s/^Rule //; s/ fired\.$$//; s/^/model: $$name: trace: /"; \
	    echo "model: $$name: FAILED (exit $$rc) after $$((end - start)) s"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
