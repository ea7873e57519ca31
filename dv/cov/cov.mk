# Line and branch coverage of the RTL over the top-level tests

COV_BUILD := $(BUILD)/cov
COV_TOP := $(COV_BUILD)/top
COV_DATA := $(COV_BUILD)/data
COV_MERGED := $(COV_BUILD)/merged.dat
COV_EXCLUSIONS := dv/cov/exclusions.txt
COV_TARGET ?= 90
COV_JOBS ?= 3
COV_MIN_FREE_GB ?= 8

# This file is read before dv/top/top.mk, so the test list is expanded late
# and the build depends on the source folders rather than on TOP_DEPS.
# top-model-check runs the reference model on its own, without RTL.
COV_TOP_TESTS = $(filter-out top-model-check,$(TOP_TESTS))
COV_DEPS := $(wildcard dv/top/* dv/model/* $(RTL)/*.sv $(RTL)/*.f $(RTL)/*.vlt) dv/cov/cov.vlt
COV_BINARIES := $(addprefix $(COV_TOP)/,$(addsuffix /obj/Vtb_psb_top,small large))

.PHONY: coverage

# A coverage build of the top takes about 3.2 GB, so we wait for free memory
# and build small before large, never both at once.
$(COV_BINARIES): $(COV_TOP)/%/obj/Vtb_psb_top: $(COV_DEPS)
	@mkdir -p $(@D)
	@while [ $$(free -g | awk '/^Mem:/ {print $$7}') -lt $(COV_MIN_FREE_GB) ]; do \
		echo "coverage: waiting for $(COV_MIN_FREE_GB) GB of free memory"; sleep 60; done
	($(TOP_VERILATOR) --coverage-line --coverage-user dv/cov/cov.vlt --top-module tb_psb_top \
		$(if $(filter large,$*),-DPSB_LARGE) --Mdir $(@D) $(call top_rtl,$*) $(TOP_DV) && \
		$(MAKE) -j 2 -C $(@D) -f Vtb_psb_top.mk Vtb_psb_top) \
		> $(COV_TOP)/$*.build.log 2>&1 || (tail -n 40 $(COV_TOP)/$*.build.log; exit 1)

$(COV_TOP)/large/obj/Vtb_psb_top: | $(COV_TOP)/small/obj/Vtb_psb_top

# The tests call $(TOP_BUILD)/<build>/Vtb_psb_top, which here is a script that
# runs the coverage binary with a coverage file of its own per test and seed
$(COV_TOP)/%/Vtb_psb_top: $(COV_TOP)/%/obj/Vtb_psb_top dv/cov/cov_run.sh
	cp dv/cov/cov_run.sh $@

# Every test runs even after a failure, so the figures are printed either way
coverage: $(COV_TOP)/small/Vtb_psb_top $(COV_TOP)/large/Vtb_psb_top
	@start=$$(date +%s); status=0; \
	[ -n "$(COV_TOP_TESTS)" ] || { echo "coverage: no top-level tests listed"; echo "coverage: FAIL"; exit 1; }; \
	rm -rf $(COV_DATA) $(COV_BUILD)/annotate $(COV_MERGED); mkdir -p $(COV_DATA); \
	PSB_COV_DATA=$(abspath $(COV_DATA)) $(MAKE) --no-print-directory -k -j $(COV_JOBS) TOP_BUILD=$(COV_TOP) \
		-o $(COV_TOP)/small/Vtb_psb_top -o $(COV_TOP)/large/Vtb_psb_top $(COV_TOP_TESTS) \
		|| { echo "coverage: a test failed"; status=1; }; \
	runs=$$(sort -u $(COV_DATA)/expected.txt 2>/dev/null | wc -l); \
	for dat in $$(sort -u $(COV_DATA)/expected.txt 2>/dev/null); do \
		[ -s $$dat ] || { echo "coverage: missing $$dat"; status=1; }; done; \
	[ $$runs -gt 0 ] || { echo "coverage: no coverage files written"; status=1; }; \
	echo "coverage: $$runs simulator runs"; \
	verilator_coverage --write $(COV_MERGED) $(COV_DATA)/*.dat || status=1; \
	verilator_coverage --annotate $(COV_BUILD)/annotate --annotate-min 1 $(COV_MERGED) > /dev/null || status=1; \
	$(PYTHON) scripts/cov_summary.py --exclusions $(COV_EXCLUSIONS) --target $(COV_TARGET) \
		--uncovered $(COV_BUILD)/uncovered.txt $(COV_MERGED) > $(COV_BUILD)/summary.txt || status=1; \
	cat $(COV_BUILD)/summary.txt; \
	grep -q '^coverage: target met' $(COV_BUILD)/summary.txt 2>/dev/null || status=1; \
	echo "coverage: $$(( $$(date +%s) - start )) s for the runs and the summary"; \
	if [ $$status -eq 0 ]; then echo "coverage: PASS"; else echo "coverage: FAIL"; exit 1; fi
