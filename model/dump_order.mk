# Murphi model of the dump ordering protocol. The design must pass, and each
# variant that drops one of its rules must fail an invariant.
MODELS += model-dump

BUILD ?= build
DUMP_MODEL_DIR := $(BUILD)/model
DUMP_VARIANTS := 1 2 3 4 5

.PHONY: model-dump
model-dump:
	mkdir -p $(DUMP_MODEL_DIR)
	rumur --threads 2 --output $(DUMP_MODEL_DIR)/dump_order.c model/dump_order.m
	cc -O2 -mcx16 -o $(DUMP_MODEL_DIR)/dump_order $(DUMP_MODEL_DIR)/dump_order.c -lpthread
	timeout 300 $(DUMP_MODEL_DIR)/dump_order > $(DUMP_MODEL_DIR)/dump_order.log
	grep -q "No error found" $(DUMP_MODEL_DIR)/dump_order.log
	tail -n 3 $(DUMP_MODEL_DIR)/dump_order.log
	for v in $(DUMP_VARIANTS); do \
	  base=$(DUMP_MODEL_DIR)/dump_order_v$$v; \
	  sed "s/^  VARIANT: 0;/  VARIANT: $$v;/" model/dump_order.m > $$base.m || exit 1; \
	  rumur --threads 2 --output $$base.c $$base.m || exit 1; \
	  cc -O2 -mcx16 -o $$base $$base.c -lpthread || exit 1; \
	  if timeout 300 $$base > $$base.log; then echo "variant $$v not caught"; exit 1; fi; \
	  grep -q 'invariant ".*" failed' $$base.log || { echo "variant $$v: no invariant failure"; exit 1; }; \
	  echo "variant $$v caught: $$(grep -o 'invariant ".*" failed' $$base.log)"; \
	done
