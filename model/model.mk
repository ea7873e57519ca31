# Murphi model of the wcq list-update pipeline. The design must pass, and each
# variant that removes one mechanism must fail a check.
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_THREADS ?= 2
WCQ_VARIANTS := 1 2 3 4 5
WCQ_CAUGHT := invariant ".*" failed|Assertion failed|read of undefined value

MODELS += model-wcq

.PHONY: model-wcq
model-wcq:
	@mkdir -p $(BUILD)/model
	$(RUMUR) --threads $(MODEL_THREADS) --pack-state off --output $(BUILD)/model/wcq.c model/wcq_pipeline.m
	$(MODEL_CC) -O2 -mcx16 -o $(BUILD)/model/wcq $(BUILD)/model/wcq.c -lpthread
	@$(BUILD)/model/wcq > $(BUILD)/model/wcq.log 2>&1; rc=$$?; \
	  grep -A6 "^Status:" $(BUILD)/model/wcq.log; \
	  if [ $$rc -ne 0 ] || ! grep -q "No error found" $(BUILD)/model/wcq.log; then \
	    echo "model-wcq: FAIL (see $(BUILD)/model/wcq.log)"; exit 1; fi

	@for v in $(WCQ_VARIANTS); do \
	  base=$(BUILD)/model/wcq_v$$v; \
	  sed "s/^  VARIANT: 0;/  VARIANT: $$v;/" model/wcq_pipeline.m > $$base.m || exit 1; \
	  { $(RUMUR) --threads $(MODEL_THREADS) --pack-state off --output $$base.c $$base.m && \
	    $(MODEL_CC) -O2 -mcx16 -o $$base $$base.c -lpthread; } > $$base.build.log 2>&1 || \
	    { echo "variant $$v: build failed (see $$base.build.log)"; exit 1; }; \
	  if timeout 300 $$base > $$base.log 2>&1; then echo "variant $$v not caught"; exit 1; fi; \
	  msg=$$(grep -m1 -E '$(WCQ_CAUGHT)' $$base.log | sed -E 's/^\s+//; s/[^ ]+\.m:[0-9.-]+: //'); \
	  [ -n "$$msg" ] || { echo "variant $$v: no check failed (see $$base.log)"; exit 1; }; \
	  echo "variant $$v caught: $$msg"; \
	done
	@echo "model-wcq: PASS"
