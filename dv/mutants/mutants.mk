# Mutation check on a copy of the RTL

# every unit unless a list is given
MUTANT_UNITS ?=
MUTANT_JOBS ?= 3
MUTANT_TIMEOUT ?= 600
MUTANT_BASE_TIMEOUT ?= 3600

# The copy's build links the BCH vectors of the normal build, so galois runs
# once and not once for each row.
MUTANT_ARGS := -j $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --base-timeout $(MUTANT_BASE_TIMEOUT) \
	--link bch/vectors=$(BUILD)/bch/vectors

.PHONY: mutants

mutants: bch-vectors
	TOP_BUILDS_AT_ONCE=$(TOP_BUILDS_AT_ONCE) $(PYTHON) scripts/mutants.py --build $(BUILD)/mutants run $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS)) \
		$(MUTANT_ARGS)

# Equivalence proof of row m03 by eqy: gold/ holds the RTL, gate/ the RTL
# with the row applied
EQY ?= eqy
M03_BUILD := $(BUILD)/mutants/m03

.PHONY: mutant-m03-proof

mutant-m03-proof:
	@rm -rf $(M03_BUILD) && mkdir -p $(M03_BUILD)
	cp -r $(RTL) $(M03_BUILD)/gold
	cp -r $(RTL) $(M03_BUILD)/gate
	$(PYTHON) dv/mutants/apply_row.py m03 $(M03_BUILD)/gate
	@start=$$(date +%s); \
	cd $(M03_BUILD) && $(EQY) -f $(abspath dv/mutants/m03.eqy) > eqy.log 2>&1; rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 0 ] && grep -q 'Successfully proved designs equivalent' eqy.log; then \
		echo "mutant-m03-proof: PASS ($$seconds s)"; \
	else \
		tail -5 eqy.log; echo "mutant-m03-proof: FAIL (exit $$rc, $$seconds s, log in $(M03_BUILD)/eqy.log)"; exit 1; \
	fi
