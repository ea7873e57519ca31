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
