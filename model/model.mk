# Murphi model of the wcq list-update pipeline
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_THREADS ?= 2

MODELS += model-wcq

.PHONY: model-wcq
model-wcq:
	@mkdir -p $(BUILD)/model
	$(RUMUR) --threads $(MODEL_THREADS) --pack-state off --output $(BUILD)/model/wcq.c model/wcq_pipeline.m
	$(MODEL_CC) -O2 -mcx16 -o $(BUILD)/model/wcq $(BUILD)/model/wcq.c -lpthread
	@$(BUILD)/model/wcq > $(BUILD)/model/wcq.log 2>&1; rc=$$?; \
	  grep -A6 "^Status:" $(BUILD)/model/wcq.log; \
	  if [ $$rc -ne 0 ] || ! grep -q "No error found" $(BUILD)/model/wcq.log; then \
	    echo "model-wcq: FAIL (see $(BUILD)/model/wcq.log)"; exit 1; fi; \
	  echo "model-wcq: PASS"
