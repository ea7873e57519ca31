# Gate-level simulation of the synthesized large build (outside CI)

GATE_BUILD := $(BUILD)/gate
IVERILOG ?= iverilog
GATE_JOBS ?= 3
VVP ?= vvp

# The netlist that synth-netlist writes, unless NETLIST names another one
GATE_SYNTH_NETLIST := $(abspath $(BUILD))/orfs/results/asap7/psb_top_large/base/1_2_yosys.v
NETLIST ?= $(GATE_SYNTH_NETLIST)

# Cell models of the platform. Its sequential file describes the flops with
# UDP tables, which start at X in Icarus. Verilator accepts them too, but
# they triple the generated C++, so the Verilator build takes a two-state
# model of the one flop cell that synthesis uses instead.
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_CELLS_2STATE = $(filter-out %_SEQ_RVT_TT_220101.v,$(GATE_CELLS)) dv/gate/asap7_dffhqx4.v
GATE_MACROS := $(sort $(wildcard syn/models/*.sv))

# This file is read before dv/top/top.mk, so the testbench lists are
# expanded in the recipes and the build depends on the folders.
GATE_TOP_DEPS := $(wildcard dv/top/* dv/model/* $(RTL)/psb_pkg.sv $(RTL)/psb_gf_pkg.sv \
	$(RTL)/psb_crc_pkg.sv) $(GATE_MACROS) dv/gate/asap7_dffhqx4.v dv/gate/netlist.vlt dv/gate/gate.mk
GATE_VERILATOR = $(VERILATOR) --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--timescale 1ns/1ps -Idv/top -Idv/model

.PHONY: netlist-test netlist-xstart

$(GATE_SYNTH_NETLIST): $(wildcard $(RTL)/*.sv $(RTL)/*.f) syn/config.mk
	$(MAKE) --no-print-directory synth-netlist

# Verilator reads the netlist with a copy of the cells for each module
# (scripts/gate_cells.py), because its inlining time grows with the square of
# the instances of one cell.
$(GATE_BUILD)/cells/netlist.v: $(NETLIST) $(GATE_CELLS_2STATE) scripts/gate_cells.py
	@mkdir -p $(@D)
	$(PYTHON) scripts/gate_cells.py $(NETLIST) $@ $(@D)/cells.v $(GATE_CELLS_2STATE)

# No -y here: a module missing from the netlist must fail the build, not
# come from the RTL.
$(GATE_BUILD)/top/Vtb_psb_top: $(GATE_BUILD)/cells/netlist.v $(GATE_TOP_DEPS)
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	($(GATE_VERILATOR) --top-module tb_psb_top -DPSB_LARGE -DPSB_NETLIST --Mdir $(@D) \
		dv/gate/netlist.vlt $(TOP_PKGS) $(GATE_MACROS) $(GATE_BUILD)/cells/cells.v $< $(TOP_DV) && \
		$(MAKE) -j $(GATE_JOBS) -C $(@D) -f Vtb_psb_top.mk Vtb_psb_top) \
		> $(GATE_BUILD)/top.build.log 2>&1 || { tail -n 40 $(GATE_BUILD)/top.build.log; exit 1; }; \
	echo "netlist-test: build $$(( $$(date +%s) - start )) s"

netlist-test: $(GATE_BUILD)/top/Vtb_psb_top
	@start=$$(date +%s); \
	$(GATE_BUILD)/top/Vtb_psb_top $(TOP_RUN_ARGS) +verilator+seed+21 +test=large_dump \
		+timeout=6000000 > $(GATE_BUILD)/large_dump.log 2>&1; status=$$?; \
	grep -v '^- ' $(GATE_BUILD)/large_dump.log | tail -n 25; \
	echo "netlist-test: run $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ] || ! grep -q '^large_dump: PASS' $(GATE_BUILD)/large_dump.log; then \
		echo "netlist-test: FAIL, log in $(GATE_BUILD)/large_dump.log"; exit 1; fi; \
	echo "netlist-test: PASS"

$(GATE_BUILD)/xstart.vvp: $(NETLIST) dv/gate/tb_psb_xstart.sv $(GATE_MACROS) $(RTL)/psb_pkg.sv \
	dv/gate/gate.mk
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	$(IVERILOG) -g2012 -DPSB_LARGE -s tb_psb_xstart -o $@ $(RTL)/psb_pkg.sv $(GATE_MACROS) \
		$(GATE_CELLS) $(NETLIST) dv/gate/tb_psb_xstart.sv > $(GATE_BUILD)/xstart.build.log 2>&1 \
		|| { tail -n 40 $(GATE_BUILD)/xstart.build.log; exit 1; }; \
	echo "netlist-xstart: build $$(( $$(date +%s) - start )) s"

netlist-xstart: $(GATE_BUILD)/xstart.vvp
	@start=$$(date +%s); \
	$(VVP) -n $(GATE_BUILD)/xstart.vvp > $(GATE_BUILD)/xstart.log 2>&1; status=$$?; \
	tail -n 45 $(GATE_BUILD)/xstart.log; \
	echo "netlist-xstart: run $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ] || ! grep -q '^netlist_xstart: .*: PASS' $(GATE_BUILD)/xstart.log; then \
		echo "netlist-xstart: FAIL, log in $(GATE_BUILD)/xstart.log"; exit 1; fi; \
	echo "netlist-xstart: PASS"
