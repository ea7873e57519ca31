# Mutation check on copies of the RTL

MUTANT_UNITS ?= bchenc bchdec wcq seq regs
MUTANT_JOBS ?= 3
MUTANT_TIMEOUT ?= 600

# Every row links the BCH vectors of the normal build, so galois runs once
# and not once for each row.
MUTANT_ARGS := -j $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	--link bch/vectors=$(BUILD)/bch/vectors

.PHONY: mutants mutants-all

mutants: bch-vectors
	$(PYTHON) scripts/mutants.py --build $(BUILD)/mutants run --units $(MUTANT_UNITS) $(MUTANT_ARGS)

mutants-all: bch-vectors
	$(PYTHON) scripts/mutants.py --build $(BUILD)/mutants run $(MUTANT_ARGS)
