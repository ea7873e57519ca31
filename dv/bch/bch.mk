# BCH encoder lane and decoder unit tests

PYTHON ?= python3
VERILATOR ?= verilator

BCH_BUILD := $(BUILD)/bch
BCH_VECTORS := $(BCH_BUILD)/vectors
BCH_PKGS := $(RTL)/psb_pkg.sv $(RTL)/psb_gf_pkg.sv $(wildcard $(RTL)/psb_crc_pkg.sv)
BCH_RTL_DEPS := $(wildcard $(RTL)/psb_*.sv $(RTL)/*.vlt)
BCH_VERILATOR := $(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal --timescale 1ns/1ps \
	--x-assign unique --x-initial unique -y $(RTL) $(wildcard $(RTL)/*.vlt) $(BCH_PKGS)
BCH_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+7 +verilator+quiet +vectors=$(BCH_VECTORS) \
	$(SIM_ARGS)

UNIT_TESTS += test-bchenc test-bchdec test-bchdec-gf6 test-bch-accuracy
.PHONY: test-bchenc test-bchdec test-bchdec-gf6 test-bch-accuracy bch-vectors

bch-vectors: $(BCH_VECTORS)/done

$(BCH_VECTORS)/done: dv/bch/gen_bch_vectors.py
	$(PYTHON) dv/bch/gen_bch_vectors.py $(BCH_VECTORS)

$(BCH_BUILD)/bchenc/Vtb_psb_bchenc: dv/bch/tb_psb_bchenc.sv $(BCH_RTL_DEPS)
	@mkdir -p $(@D)
	$(BCH_VERILATOR) --top-module tb_psb_bchenc --Mdir $(@D) $(RTL)/psb_bchenc.sv dv/bch/tb_psb_bchenc.sv

$(BCH_BUILD)/bchdec/Vtb_psb_bchdec: dv/bch/tb_psb_bchdec.sv $(BCH_RTL_DEPS)
	@mkdir -p $(@D)
	$(BCH_VERILATOR) --top-module tb_psb_bchdec --Mdir $(@D) $(RTL)/psb_bchdec.sv dv/bch/tb_psb_bchdec.sv

$(BCH_BUILD)/bchdec_gf6/Vtb_psb_bchdec_gf6: dv/bch/tb_psb_bchdec.sv dv/bch/tb_psb_bchdec_gf6.sv $(BCH_RTL_DEPS)
	@mkdir -p $(@D)
	$(BCH_VERILATOR) --top-module tb_psb_bchdec_gf6 --Mdir $(@D) $(RTL)/psb_bchdec.sv \
		dv/bch/tb_psb_bchdec.sv dv/bch/tb_psb_bchdec_gf6.sv

# Run a testbench, show its log without the simulator trailer, and fail
# unless it exited cleanly with its own PASS line.
# $(1) test name, $(2) binary, $(3) extra plusargs
define bch_run
	@$(2) $(BCH_RUN_ARGS) $(3) > $(BCH_BUILD)/$(1).log 2>&1; status=$$?; \
	grep -v '^- ' $(BCH_BUILD)/$(1).log; \
	if [ $$status -ne 0 ] || ! grep -q '^$(1): PASS' $(BCH_BUILD)/$(1).log; then \
		echo "$(1): FAIL (exit $$status, log in $(BCH_BUILD)/$(1).log)"; exit 1; fi
endef

test-bchenc: $(BCH_BUILD)/bchenc/Vtb_psb_bchenc $(BCH_VECTORS)/done
	$(call bch_run,bchenc,$<,)

test-bchdec: $(BCH_BUILD)/bchdec/Vtb_psb_bchdec $(BCH_VECTORS)/done
	$(call bch_run,bchdec,$<,)

test-bch-accuracy: $(BCH_BUILD)/bchdec/Vtb_psb_bchdec $(BCH_VECTORS)/done
	$(call bch_run,bch_accuracy,$<,+accuracy)

test-bchdec-gf6: $(BCH_BUILD)/bchdec_gf6/Vtb_psb_bchdec_gf6 $(BCH_VECTORS)/done
	$(call bch_run,bchdec_gf6,$<,)
