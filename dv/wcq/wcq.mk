# Write-cache queue unit test, at a size where the lists fill up and at the small build's size

WCQ_BUILD := $(BUILD)/wcq
WCQ_RTL := $(RTL)/psb_pkg.sv $(RTL)/psb_ram_sp.sv $(RTL)/psb_ram_1r1w.sv $(RTL)/psb_fifo.sv \
	$(sort $(wildcard $(RTL)/psb_wcq*.sv))
WCQ_VERILATOR := $(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal --x-assign unique \
	--x-initial unique --timescale 1ns/1ps --top-module tb_psb_wcq
WCQ_SIZES := 64 2048

# Runs as ENTRIES:seed:random cycles
WCQ_RUNS := 64:1:400000 64:2:400000 2048:1:100000

UNIT_TESTS += test-wcq
.PHONY: test-wcq

# Build and run in one recipe, so that a missing source or a failed build
# still ends in the FAIL line.
test-wcq:
	@mkdir -p $(WCQ_BUILD); status=0; \
	for entries in $(WCQ_SIZES); do \
		rm -f $(WCQ_BUILD)/e$$entries/Vtb_psb_wcq; \
		if ! $(WCQ_VERILATOR) -GENTRIES=$$entries --Mdir $(WCQ_BUILD)/e$$entries $(WCQ_RTL) \
			dv/wcq/tb_psb_wcq.sv > $(WCQ_BUILD)/e$$entries.build.log 2>&1; then \
			grep -m 10 '%Error' $(WCQ_BUILD)/e$$entries.build.log; \
			echo "wcq ENTRIES=$$entries: build failed, log in $(WCQ_BUILD)/e$$entries.build.log"; \
			status=1; \
		fi; \
	done; \
	for run in $(WCQ_RUNS); do \
		entries=$${run%%:*}; rest=$${run#*:}; seed=$${rest%%:*}; cycles=$${rest#*:}; \
		binary=$(WCQ_BUILD)/e$$entries/Vtb_psb_wcq; log=$(WCQ_BUILD)/e$$entries-seed$$seed.log; \
		if [ ! -x $$binary ]; then echo "wcq ENTRIES=$$entries seed $$seed: not built"; \
			status=1; continue; fi; \
		$$binary +verilator+rand+reset+2 +verilator+seed+$$seed +verilator+quiet +seed=$$seed \
			+random_cycles=$$cycles $(SIM_ARGS) > $$log 2>&1; rc=$$?; \
		grep -v '^- ' $$log; \
		if [ $$rc -ne 0 ] || ! grep -q "^tb_psb_wcq ENTRIES=$$entries seed $$seed: PASS" $$log; then \
			status=1; fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "test-wcq: PASS"; \
	else echo "test-wcq: FAIL (logs in $(WCQ_BUILD))"; exit 1; fi
