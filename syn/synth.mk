# ASAP7 synthesis and slow-corner timing of the large build (outside CI)

FLOW_HOME ?= /opt/orfs/flow
SYNTH_WORK = $(abspath $(BUILD))/orfs
SYNTH_CORES ?= 2

# The flow runs in the build folder so that nothing it writes lands here.
SYNTH_FLOW = mkdir -p $(SYNTH_WORK) && TMPDIR=/tmp $(MAKE) --no-print-directory -C $(SYNTH_WORK) \
	-f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYNTH_WORK) \
	NUM_CORES=$(SYNTH_CORES)

.PHONY: synth synth-netlist synth-sta

synth: synth-sta

synth-netlist:
	$(SYNTH_FLOW) synth

synth-sta: synth-netlist
	$(SYNTH_FLOW) run RUN_SCRIPT=$(abspath syn/sta.tcl) RUN_LOG_NAME_STEM=1_3_sta

# The wrappers with their macro tiles and the models in syn/models, run
# against the wcq unit test at 8,192 entries and a large-build top test.
SYNTH_SIM_BUILD = $(BUILD)/fakeram
SYNTH_SIM_MODELS = -F syn/fakeram.f -DPSB_FAKERAM

.PHONY: synth-models

synth-models: $(TOP_DV)
	@mkdir -p $(SYNTH_SIM_BUILD)
	$(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal --x-assign unique --x-initial unique \
		--timescale 1ns/1ps --top-module tb_psb_wcq -GENTRIES=8192 --Mdir $(SYNTH_SIM_BUILD)/wcq \
		$(SYNTH_SIM_MODELS) $(RTL)/psb_pkg.sv $(RTL)/psb_ram_pkg.sv $(RTL)/psb_ram_hold.sv \
		$(RTL)/psb_ram_sp.sv $(RTL)/psb_fifo.sv \
		$(sort $(wildcard $(RTL)/psb_wcq*.sv)) dv/wcq/tb_psb_wcq.sv > $(SYNTH_SIM_BUILD)/wcq.build.log 2>&1
	$(SYNTH_SIM_BUILD)/wcq/Vtb_psb_wcq +verilator+rand+reset+2 +verilator+seed+1 +verilator+quiet \
		+seed=1 +random_cycles=100000 | tee $(SYNTH_SIM_BUILD)/wcq.log | grep -v '^- '
	grep -q '^tb_psb_wcq ENTRIES=8192 seed 1: PASS' $(SYNTH_SIM_BUILD)/wcq.log
	($(TOP_VERILATOR) --top-module tb_psb_top -DPSB_LARGE --Mdir $(SYNTH_SIM_BUILD)/top \
		$(SYNTH_SIM_MODELS) -F $(RTL)/psb_large.f $(TOP_DV) && \
		$(MAKE) -j 2 -C $(SYNTH_SIM_BUILD)/top -f Vtb_psb_top.mk Vtb_psb_top) > $(SYNTH_SIM_BUILD)/top.build.log 2>&1
	$(SYNTH_SIM_BUILD)/top/Vtb_psb_top $(TOP_RUN_ARGS) +verilator+seed+21 +test=large_dump \
		+timeout=6000000 | tee $(SYNTH_SIM_BUILD)/large_dump.log | grep -v '^- ' | tail -n 5
	grep -q '^large_dump: PASS' $(SYNTH_SIM_BUILD)/large_dump.log
	@echo "synth-models: PASS"
