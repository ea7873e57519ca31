# Pasubio-PLP build, lint and test entry points
BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
PYTHON    ?= python3
BUILDS    := small large
RTL       ?= rtl

export BUILD VERILATOR PYTHON RTL

UNIT_TESTS :=
TOP_TESTS  :=
MODELS     :=

.PHONY: all lint elab test model unit-tests top-tests clean
all: lint elab test

-include $(wildcard dv/*/*.mk)
-include $(wildcard model/*.mk)

# lint: Verilator -Wall and slang on each shipped build
lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	$(VERILATOR) --lint-only -Wall $(RTL)/lint_waivers.vlt -F $(RTL)/psb_$*.f --top-module psb_top_$*

lint-slang-%:
	$(SLANG) --quiet --max-constexpr-steps 10000000 -F $(RTL)/psb_$*.f --top psb_top_$*

# elab: Yosys reads the whole design and checks for latches, loops and drivers
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$*.log -p "read_slang -D SYNTHESIS --max-constexpr-steps 10000000 -F $(RTL)/psb_$*.f --top psb_top_$*; script syn/elab.ys"
	@echo "elab-$*: PASS"

test: unit-tests top-tests
	@echo "test: PASS"

unit-tests: $(UNIT_TESTS)
top-tests: $(TOP_TESTS)

model: $(MODELS)

clean:
	rm -rf $(BUILD)
