# Flash queue unit test at the small and the large build's sizes

FQ_BUILD := $(BUILD)/fqtb
FQ_RTL = $(RTL)/psb_pkg.sv $(RTL)/psb_fq_pkg.sv $(RTL)/psb_ram_sp.sv $(RTL)/psb_ram_1r1w.sv \
	$(RTL)/psb_fifo.sv $(filter-out $(RTL)/psb_fq_pkg.sv,$(sort $(wildcard $(RTL)/psb_fq*.sv)))
FQ_TB := dv/fq/psb_fq_tb_pkg.sv dv/fq/tb_psb_fq.sv
FQ_VERILATOR = $(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal --x-assign unique \
	--x-initial unique --timescale 1ns/1ps -Idv/fq --top-module tb_psb_fq \
	$(wildcard $(RTL)/*.vlt)

# Builds as name:CHANNELS:DIES:LANES:DECODERS:MAX_PAGES:ENTRIES, runs as name:seed:dumps
FQ_SIZES := small:8:4:1:1:768:2048 large:16:4:2:2:2304:8192
FQ_RUNS := small:1:4 small:2:4 large:1:3

UNIT_TESTS += test-fq
.PHONY: test-fq

# Build and run in one recipe, so that a missing source or a failed build
# still ends in the FAIL line.
test-fq:
	@mkdir -p $(FQ_BUILD); status=0; \
	for size in $(FQ_SIZES); do \
		name=$${size%%:*}; set -- $$(echo $${size#*:} | tr ':' ' '); \
		rm -f $(FQ_BUILD)/$$name/Vtb_psb_fq; \
		if ! $(FQ_VERILATOR) -GCHANNELS=$$1 -GDIES=$$2 -GLANES=$$3 -GDECODERS=$$4 -GMAX_PAGES=$$5 -GENTRIES=$$6 \
			--Mdir $(FQ_BUILD)/$$name $(FQ_RTL) $(FQ_TB) > $(FQ_BUILD)/$$name.build.log 2>&1; then \
			grep -m 10 '%Error' $(FQ_BUILD)/$$name.build.log; \
			echo "fq $$name: build failed, log in $(FQ_BUILD)/$$name.build.log"; \
			status=1; \
		fi; \
	done; \
	for run in $(FQ_RUNS); do \
		name=$${run%%:*}; rest=$${run#*:}; seed=$${rest%%:*}; dumps=$${rest#*:}; \
		binary=$(FQ_BUILD)/$$name/Vtb_psb_fq; log=$(FQ_BUILD)/$$name-seed$$seed.log; \
		if [ ! -x $$binary ]; then echo "fq $$name seed $$seed: not built"; \
			status=1; continue; fi; \
		$$binary +verilator+rand+reset+2 +verilator+seed+$$seed +verilator+quiet +seed=$$seed \
			+dumps=$$dumps $(SIM_ARGS) > $$log 2>&1; rc=$$?; \
		grep -v -E '^- |^case |: pass$$' $$log; \
		if [ $$rc -ne 0 ] || ! grep -q "^tb_psb_fq .* seed $$seed: PASS" $$log; then \
			echo "fq $$name seed $$seed: FAIL (exit $$rc, log in $$log)"; status=1; fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "test-fq: PASS"; \
	else echo "test-fq: FAIL (logs in $(FQ_BUILD))"; exit 1; fi
