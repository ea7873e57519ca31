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

FQ_NAMES := $(foreach size,$(FQ_SIZES),$(firstword $(subst :, ,$(size))))
FQ_RUN_TARGETS := $(addprefix fq-run-,$(subst :,-,$(FQ_RUNS)))

UNIT_TESTS += test-fq
.PHONY: test-fq $(addprefix fq-build-,$(FQ_NAMES)) $(FQ_RUN_TARGETS)

# Each size builds and each run runs as its own target, so that they share the
# caller's -j. None of them fails make. A build always starts afresh, and a
# run leaves its result line in <run>.result, so that a missing source or a
# failed build still ends in a FAIL line of test-fq.
test-fq: $(FQ_RUN_TARGETS)
	@status=0; for run in $(subst :,-,$(FQ_RUNS)); do \
		cat $(FQ_BUILD)/$$run.result 2>/dev/null || { echo "fq $$run: no result"; status=1; continue; }; \
		grep -q ': PASS$$' $(FQ_BUILD)/$$run.result || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "test-fq: PASS"; \
	else echo "test-fq: FAIL (logs in $(FQ_BUILD))"; exit 1; fi

$(addprefix fq-build-,$(FQ_NAMES)): fq-build-%:
	@mkdir -p $(FQ_BUILD); rm -f $(FQ_BUILD)/$*/Vtb_psb_fq; \
	size="$(filter $*:%,$(FQ_SIZES))"; set -- $$(echo $${size#*:} | tr ':' ' '); \
	if ! $(FQ_VERILATOR) -GCHANNELS=$$1 -GDIES=$$2 -GLANES=$$3 -GDECODERS=$$4 -GMAX_PAGES=$$5 -GENTRIES=$$6 \
		--Mdir $(FQ_BUILD)/$* $(FQ_RTL) $(FQ_TB) > $(FQ_BUILD)/$*.build.log 2>&1; then \
		grep -m 10 '%Error' $(FQ_BUILD)/$*.build.log; \
		echo "fq $*: build failed, log in $(FQ_BUILD)/$*.build.log"; \
	fi

# fq-run-<size>-<seed>-<dumps>
$(FQ_RUN_TARGETS): fq-run-%:
	@run=$*; name=$${run%%-*}; rest=$${run#*-}; seed=$${rest%%-*}; dumps=$${rest#*-}; \
	binary=$(FQ_BUILD)/$$name/Vtb_psb_fq; log=$(FQ_BUILD)/$$name-seed$$seed.log; \
	result=$(FQ_BUILD)/$*.result; rm -f $$result; \
	if [ ! -x $$binary ]; then echo "fq $$name seed $$seed: not built" > $$result; exit 0; fi; \
	$$binary +verilator+rand+reset+2 +verilator+seed+$$seed +verilator+quiet +seed=$$seed \
		+dumps=$$dumps $(SIM_ARGS) > $$log 2>&1; rc=$$?; \
	grep -v -E '^- |^case |: pass$$' $$log; \
	if [ $$rc -ne 0 ] || ! grep -q "^tb_psb_fq .* seed $$seed: PASS" $$log; then \
		echo "fq $$name seed $$seed: FAIL (exit $$rc, log in $$log)" > $$result; \
	else echo "fq $$name seed $$seed: PASS" > $$result; fi

$(foreach run,$(FQ_RUNS),$(eval fq-run-$(subst :,-,$(run)): fq-build-$(firstword $(subst :, ,$(run)))))
