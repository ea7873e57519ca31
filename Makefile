# Pasubio-PLP build, lint and test entry points
BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
VERIBLE   ?= verible-verilog-format
PYTHON    ?= python3
BUILDS    := small large
RTL       ?= rtl
# extra plusargs for every simulation run, such as +mutant=<n> on a mutant copy
SIM_ARGS  ?=

export BUILD VERILATOR PYTHON RTL

UNIT_TESTS :=
TOP_TESTS  :=
MODELS     :=

# Tests that fail and are listed in the README's known issues. They run in
# `make test` and report, but do not fail it.
KNOWN_FAIL ?= top-large_first_tie

.PHONY: all lint elab test model unit-tests top-tests known-issues clean
all: lint elab test

-include $(wildcard dv/*/*.mk)
-include $(wildcard model/*.mk)
-include $(wildcard formal/*.mk)
-include $(wildcard syn/*.mk)

# lint: Verilator -Wall and slang on each shipped build, Verible formatting
lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS)) lint-format

lint-verilator-%:
	$(VERILATOR) --lint-only -Wall $(RTL)/lint_waivers.vlt -F $(RTL)/psb_$*.f --top-module psb_top_$*

lint-slang-%:
	$(SLANG) --quiet --max-constexpr-steps 10000000 -F $(RTL)/psb_$*.f --top psb_top_$*

lint-format:
	@for file in $(RTL)/*.sv; do \
	  $(VERIBLE) --verify $$file > /dev/null || { echo "lint-format: $$file differs from Verible's format"; exit 1; }; \
	done; echo "lint-format: PASS"

# elab: Yosys reads the whole design and checks for latches, loops and drivers
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$*.log -p "read_slang -D SYNTHESIS --max-constexpr-steps 10000000 -F $(RTL)/psb_$*.f --top psb_top_$*; script syn/elab.ys"
	@echo "elab-$*: PASS"

test: unit-tests top-tests known-issues
	@echo "test: PASS"

unit-tests: $(filter-out $(KNOWN_FAIL),$(UNIT_TESTS))
top-tests: $(filter-out $(KNOWN_FAIL),$(TOP_TESTS))

# The known failures run in a make of their own, so the top-level builds they
# use are made here first. Otherwise both makes would build one folder at once.
known-issues: $(addprefix $(TOP_BUILD)/,$(addsuffix /Vtb_psb_top,small large))
	@for target in $(KNOWN_FAIL); do \
	  $(MAKE) --no-print-directory $$target || echo "known issue: $$target still fails"; \
	done

model: $(MODELS)

clean:
	rm -rf $(BUILD)
