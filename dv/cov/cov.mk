# Line and branch coverage of the RTL over the top-level tests

COV_BUILD := $(BUILD)/cov
COV_MERGED := $(COV_BUILD)/merged.dat
COV_EXCLUSIONS := dv/cov/exclusions.txt
COV_TARGET ?= 90

# The tests of make test write the data on coverage builds of the top
# (dv/top/top.mk), and this target only merges and summarizes it. The list
# is expanded late because this file is read before dv/top/top.mk.
# top-model-check runs the reference model alone, without RTL.
COV_TOP_TESTS = $(filter-out top-model-check $(KNOWN_FAIL),$(TOP_TESTS))

.PHONY: coverage

# Each test names its files in <test>.expected after a pass, and a rebuild of
# the top clears its folder, so a missing or stale run shows as a missing file.
coverage:
	@status=0; files=""; \
	[ -n "$(COV_TOP_TESTS)" ] || { echo "coverage: no top-level tests listed"; echo "coverage: FAIL"; exit 1; }; \
	rm -rf $(COV_BUILD)/annotate $(COV_MERGED); mkdir -p $(COV_BUILD); \
	$(MAKE) --no-print-directory -q $(TOP_BUILD)/small/Vtb_psb_top $(TOP_BUILD)/large/Vtb_psb_top || \
		{ echo "coverage: a top build is older than its sources or flags (make test first)"; status=1; }; \
	for target in $(COV_TOP_TESTS); do \
		test=$${target#top-}; expected=$$(ls $(TOP_COV_DATA)/*/$$test.expected 2>/dev/null); \
		if [ $$(echo "$$expected" | grep -c .) -ne 1 ]; then \
			echo "coverage: no passing run of $$target since the last build (make test first)"; \
			status=1; continue; fi; \
		for dat in $$(cat $$expected); do \
			if [ -s $$dat ]; then files="$$files $$dat"; \
			else echo "coverage: missing $$dat"; status=1; fi; \
		done; \
	done; \
	echo "coverage: $$(echo $$files | wc -w) simulator runs of $(words $(COV_TOP_TESTS)) test targets"; \
	[ -n "$$files" ] || { echo "coverage: FAIL"; exit 1; }; \
	verilator_coverage --write $(COV_MERGED) $$files || status=1; \
	verilator_coverage --annotate $(COV_BUILD)/annotate --annotate-min 1 $(COV_MERGED) > /dev/null || status=1; \
	$(PYTHON) scripts/cov_summary.py --exclusions $(COV_EXCLUSIONS) --target $(COV_TARGET) \
		--uncovered $(COV_BUILD)/uncovered.txt $(COV_MERGED) > $(COV_BUILD)/summary.txt || status=1; \
	cat $(COV_BUILD)/summary.txt; \
	grep -q '^coverage: target met' $(COV_BUILD)/summary.txt 2>/dev/null || status=1; \
	if [ $$status -eq 0 ]; then echo "coverage: PASS"; else echo "coverage: FAIL"; exit 1; fi
