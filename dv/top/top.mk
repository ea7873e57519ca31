# Top-level reference model check and tests

TOP_BUILD := $(BUILD)/top
TOP_PKGS := $(RTL)/psb_pkg.sv $(RTL)/psb_gf_pkg.sv $(wildcard $(RTL)/psb_crc_pkg.sv)
TOP_MODEL := dv/model/psb_model_pkg.sv
TOP_MODEL_INC := $(wildcard dv/model/*.svh)
TOP_DV := $(TOP_MODEL) dv/top/psb_tb_pkg.sv dv/top/psb_pmic_bfm.sv dv/top/psb_pm_bfm.sv \
	dv/top/psb_dram_bfm.sv dv/top/psb_flash_bfm.sv dv/top/psb_host_bfm.sv dv/top/psb_apb_bfm.sv \
	dv/top/tb_psb_top.sv
TOP_DEPS := $(TOP_DV) $(TOP_MODEL_INC) dv/top/psb_top_tests.svh dv/top/psb_resume_tests.svh \
	dv/top/psb_fault_tests.svh dv/top/psb_repeat_tests.svh dv/top/psb_large_tests.svh \
	dv/top/psb_health_tests.svh dv/top/psb_irq_tests.svh dv/top/psb_budget_tests.svh \
	dv/top/psb_full_chain_tests.svh dv/top/psb_measure_tests.svh dv/top/psb_walk_tests.svh \
	dv/top/psb_retry_tests.svh dv/top/top.mk \
	dv/top/psb_command_tests.svh dv/top/psb_port_tests.svh \
	dv/top/cold_tests.mk \
	$(wildcard $(RTL)/*.sv $(RTL)/*.f $(RTL)/*.vlt)
TOP_VERILATOR := $(VERILATOR) --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--timescale 1ns/1ps -Idv/top -Idv/model -y $(RTL)
TOP_RUN_ARGS := +verilator+rand+reset+2 +verilator+quiet $(SIM_ARGS)

# The file list when it exists (its paths are relative to $(RTL)/), otherwise
# every RTL file, packages first
top_rtl = $(if $(wildcard $(RTL)/psb_$(1).f),-F $(RTL)/psb_$(1).f,$(TOP_PKGS) \
	$(filter-out $(TOP_PKGS),$(wildcard $(RTL)/*.sv)))

TOP_SMALL_TESTS := smoke_dump one_channel all_classes dram_error two_dumps fence_latency glitch fence_cases \
	flush_at_fence reset_cases energy
TOP_RESUME_TESTS := resume_basic resume_damage resume_fallback resume_no_dump resume_failed_copy \
	resume_stop resume_unplaced
TOP_FAULT_TESTS := regs_cases repeat_dump min_pool order_cases
TOP_CHAIN_TESTS := repeat_cases repeat_cut tag_pages repeat_chain repeat_recharged generation_wrap
TOP_LARGE_TESTS := large_resume large_prog_fail large_energy_cut large_dram_errors large_reset_dump \
	large_read_turns large_resume_copies large_resume_stop large_resume_reset large_resume_deep_blocks \
	large_fallback_bound large_slow_status large_resume_decoder_edges large_resume_read_times \
	large_resume_lapse_die
TOP_TESTS += top-model-check $(addprefix top-,$(TOP_SMALL_TESTS)) top-large_dump \
	$(addprefix top-,$(TOP_RESUME_TESTS)) $(addprefix top-,$(TOP_FAULT_TESTS)) \
	$(addprefix top-,$(TOP_CHAIN_TESTS)) top-large_tag_pages $(addprefix top-,$(TOP_LARGE_TESTS))
TOP_MEASURE := power-cut measure-dump measure-resume measure-resume-fast measure-resume-slc

# The slowest tests, which CI names ahead of make test so that they start
# as soon as their build is done
TOP_FIRST := top-full_chain top-repeat_recharged top-repeat_chain top-power_cut_short top-repeat_cases \
	top-order_cases top-large_tag_pages
.PHONY: top-first
top-first: $(filter-out $(KNOWN_FAIL),$(TOP_FIRST))

.PHONY: top-model-check $(addprefix top-,$(TOP_SMALL_TESTS)) top-large_dump \
	$(addprefix top-,$(TOP_RESUME_TESTS)) $(addprefix top-,$(TOP_FAULT_TESTS)) \
	$(addprefix top-,$(TOP_CHAIN_TESTS)) top-large_tag_pages $(addprefix top-,$(TOP_LARGE_TESTS)) $(TOP_MEASURE)

$(TOP_BUILD)/model_vectors.txt: dv/top/gen_model_vectors.py
	@mkdir -p $(@D)
	$(PYTHON) dv/top/gen_model_vectors.py $@.tmp && mv $@.tmp $@

$(TOP_BUILD)/model/Vtb_psb_model: $(TOP_MODEL) $(TOP_MODEL_INC) dv/top/tb_psb_model.sv $(TOP_PKGS) dv/top/top.mk
	@mkdir -p $(@D)
	($(TOP_VERILATOR) --top-module tb_psb_model --Mdir $(@D) $(TOP_PKGS) $(TOP_MODEL) \
		dv/top/tb_psb_model.sv && $(MAKE) -C $(@D) -f Vtb_psb_model.mk $(TOP_CXX_ARGS) Vtb_psb_model) \
		> $(TOP_BUILD)/model.build.log 2>&1 || (tail -n 40 $(TOP_BUILD)/model.build.log; exit 1)

# Both builds carry line and user coverage, so that one run of each test
# serves make test and make coverage. TOP_COVERAGE=0 leaves it out (the
# mutant copies). The flags are kept in a file, so that a change of them
# rebuilds. TOP_TEST_OPT=0 compiles the tests themselves without
# optimization, which halves the compile but slows the longer tests by up to
# half, so only the mutant copies take it.
TOP_COVERAGE ?= 1
TOP_TEST_OPT ?= 1
TOP_EXTRA_FLAGS ?=
top_flags = $(if $(filter large,$(1)),-DPSB_LARGE) $(TOP_EXTRA_FLAGS) \
	$(if $(filter 1,$(TOP_COVERAGE)),--coverage-line --coverage-user dv/cov/cov.vlt)
top_make_files = -f Vtb_psb_top.mk $(if $(filter 0,$(TOP_TEST_OPT)),-f $(abspath dv/top/cold_tests.mk))
TOP_COV_DATA := $(BUILD)/cov/data
TOP_CXX_ARGS ?=

$(foreach build,small large,$(shell mkdir -p $(TOP_BUILD)/$(build) && \
	(echo '$(call top_flags,$(build)) $(top_make_files)' | cmp -s - $(TOP_BUILD)/$(build)/flags || \
	echo '$(call top_flags,$(build)) $(top_make_files)' > $(TOP_BUILD)/$(build)/flags)))

# Verilator and the C++ compiler run one after the other, so the memory of
# the first (about 3 GB) is free before the second starts. The compile takes
# its jobs from the make that called it. A rebuild drops the coverage data of
# the old binary.
$(addprefix $(TOP_BUILD)/,$(addsuffix /Vtb_psb_top,small large)): $(TOP_BUILD)/%/Vtb_psb_top: $(TOP_DEPS) \
		dv/cov/cov.vlt $(TOP_BUILD)/%/flags
	@mkdir -p $(@D)
	@rm -rf $(TOP_COV_DATA)/$*
	($(TOP_VERILATOR) --top-module tb_psb_top $(call top_flags,$*) --Mdir $(@D) \
		$(call top_rtl,$*) $(TOP_DV) && $(MAKE) -C $(@D) $(top_make_files) $(TOP_CXX_ARGS) Vtb_psb_top) \
		> $(TOP_BUILD)/$*.build.log 2>&1 || (tail -n 40 $(TOP_BUILD)/$*.build.log; exit 1)

# With TOP_BUILDS_AT_ONCE=1 the small build waits for the large one, which
# needs less memory, and the longest test, on the large build, starts sooner
TOP_BUILDS_AT_ONCE ?= 2
ifeq ($(TOP_BUILDS_AT_ONCE),1)
$(TOP_BUILD)/small/Vtb_psb_top: | $(TOP_BUILD)/large/Vtb_psb_top
endif

# Run one test and fail unless its own PASS line is there and it exited
# cleanly. Its coverage file goes under the build's data folder, named in
# <test>.expected, and a failed run leaves neither.
# $(1) test, $(2) build, $(3) seed, $(4) extra plusargs
define top_run
	@data=$(TOP_COV_DATA)/$(2); mkdir -p $$data; rm -f $$data/$(1).expected $$data/$(1).dat; \
	start=$$(date +%s); \
	$(TOP_BUILD)/$(2)/Vtb_psb_top $(TOP_RUN_ARGS) +verilator+seed+$(3) +test=$(1) $(4) \
		+verilator+coverage+file+$$data/$(1).dat > $(TOP_BUILD)/$(1).log 2>&1; status=$$?; \
	grep -v '^- ' $(TOP_BUILD)/$(1).log | tail -n 25; \
	if [ $$status -ne 0 ] || ! grep -q '^$(1): PASS' $(TOP_BUILD)/$(1).log; then \
		grep -q '^$(1): FAIL' $(TOP_BUILD)/$(1).log || echo "$(1): FAIL (exit $$status, no result line)"; \
		rm -f $$data/$(1).dat; echo "log in $(TOP_BUILD)/$(1).log"; exit 1; fi; \
	echo $$data/$(1).dat > $$data/$(1).expected; \
	echo "$(1): $$(( $$(date +%s) - start )) s"
endef

top-model-check: $(TOP_BUILD)/model/Vtb_psb_model $(TOP_BUILD)/model_vectors.txt
	@$(TOP_BUILD)/model/Vtb_psb_model +vectors=$(TOP_BUILD)/model_vectors.txt \
		> $(TOP_BUILD)/model_check.log 2>&1; status=$$?; \
	grep -v '^- ' $(TOP_BUILD)/model_check.log; \
	if [ $$status -ne 0 ] || ! grep -q '^model_check: PASS' $(TOP_BUILD)/model_check.log; then exit 1; fi

top-smoke_dump: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,smoke_dump,small,11,+timeout=1500000)

top-one_channel: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,one_channel,small,29,+timeout=2000000)

top-all_classes: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,all_classes,small,12,+timeout=6000000)

top-dram_error: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,dram_error,small,13,+timeout=1500000)

top-two_dumps: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,two_dumps,small,14,+timeout=3000000)

top-fence_latency: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,fence_latency,small,15,+timeout=3000000)

top-glitch: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,glitch,small,16,+timeout=3000000)

top-fence_cases: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,fence_cases,small,17,+timeout=8000000)

top-flush_at_fence: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,flush_at_fence,small,18,+timeout=2000000)

top-reset_cases: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,reset_cases,small,19,+timeout=3000000)

top-energy: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,energy,small,20,+timeout=4000000)

top-large_dump: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_dump,large,21,+timeout=6000000)

top-large_resume: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_resume,large,51,+timeout=4000000)

top-large_prog_fail: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_prog_fail,large,52,+timeout=4000000)

top-large_energy_cut: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_energy_cut,large,53,+timeout=4000000)

top-large_dram_errors: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_dram_errors,large,54,+timeout=4000000)

top-large_reset_dump: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_reset_dump,large,55,+timeout=4000000)

top-large_read_turns: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_read_turns,large,56,+timeout=6000000)

top-large_resume_copies: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_resume_copies,large,57,+timeout=4000000)

top-large_resume_stop: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_resume_stop,large,58,+timeout=4000000)

top-large_resume_reset: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_resume_reset,large,59,+timeout=4000000)

top-large_resume_deep_blocks: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_resume_deep_blocks,large,83,+timeout=2000000)

top-large_fallback_bound: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_fallback_bound,large,84,+timeout=3000000)

top-large_slow_status: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_slow_status,large,85,+timeout=4000000)

top-large_resume_decoder_edges: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_resume_decoder_edges,large,84,+timeout=30000000)

top-large_resume_read_times: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_resume_read_times,large,85,+timeout=3000000)

top-large_resume_lapse_die: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_resume_lapse_die,large,86,+timeout=3000000)

top-resume_basic: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,resume_basic,small,22,+timeout=2000000)

top-resume_damage: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,resume_damage,small,23,+timeout=2000000)

top-resume_fallback: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,resume_fallback,small,24,+timeout=3000000)

top-resume_no_dump: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,resume_no_dump,small,25,+timeout=2000000)

top-resume_failed_copy: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,resume_failed_copy,small,26,+timeout=2000000)

top-resume_stop: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,resume_stop,small,27,+timeout=3000000)

top-resume_unplaced: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,resume_unplaced,small,28,+timeout=2000000)

top-regs_cases: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,regs_cases,small,29,+timeout=200000)

top-repeat_dump: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,repeat_dump,small,30,+timeout=3000000)

top-min_pool: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,min_pool,small,31,+timeout=8000000)

top-order_cases: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,order_cases,small,32,+timeout=8000000)

top-repeat_chain: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,repeat_chain,small,34,+timeout=12000000)

top-repeat_recharged: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,repeat_recharged,small,35,+timeout=14000000)

top-repeat_cases: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,repeat_cases,small,36,+timeout=12000000)

top-repeat_cut: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,repeat_cut,small,37,+timeout=6000000)

top-tag_pages: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,tag_pages,small,38,+timeout=4000000)

top-generation_wrap: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,generation_wrap,small,41,+timeout=8000000)

top-large_tag_pages: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_tag_pages,large,39,+timeout=6000000)

# Power cuts in $(2) simulator runs over separate trial ranges, seeds from
# $(4) on and logs $(5)_<run>.log, with the plusargs $(6). At least $(3) of
# the $(1) resumes must agree with the model.
define power_cut_run
	@start=$$(date +%s); per=$$(( $(1) / $(2) )); \
	data=$(TOP_COV_DATA)/small; mkdir -p $$data; rm -f $$data/$(5).expected $$data/$(5)_*.dat; \
	for job in $$(seq 0 $$(( $(2) - 1 ))); do \
		count=$$per; [ $$job -eq $$(( $(2) - 1 )) ] && count=$$(( $(1) - job * per )); \
		$(TOP_BUILD)/small/Vtb_psb_top $(TOP_RUN_ARGS) +verilator+seed+$$(( $(4) + job )) \
			+test=power_cut +first_trial=$$(( job * per )) +trials=$$count +timeout=2000000000 \
			+max_misses=$$(( $(1) - $(3) )) $(6) +verilator+coverage+file+$$data/$(5)_$$job.dat \
			> $(TOP_BUILD)/$(5)_$$job.log 2>&1 & \
	done; wait; failed=0; \
	agreed=0; runs=0; for job in $$(seq 0 $$(( $(2) - 1 ))); do \
		log=$(TOP_BUILD)/$(5)_$$job.log; grep '^\[.*miss:' $$log; \
		line=$$(grep '^power_cut: trials [0-9]' $$log) || { failed=1; echo "no result in $$log"; continue; }; \
		echo "$$line"; grep -q '^power_cut: PASS' $$log || failed=1; \
		agreed=$$(( agreed + $$(echo "$$line" | awk '{print $$6}') )); \
		runs=$$(( runs + $$(echo "$$line" | awk '{print $$8}') )); done; \
	for job in $$(seq 0 $$(( $(2) - 1 ))); do cat $(TOP_BUILD)/$(5)_$$job.log; done | \
		awk -F': ' '/^power_cut: (cuts in|setups with) / {count[$$2] += $$3} \
		END {for (name in count) print "power_cut: " name ": " count[name]}' | sort; \
	echo "power_cut: $$agreed of $$runs resumes agree with the model, $$(( $$(date +%s) - start )) s"; \
	if [ $$failed -ne 0 ] || [ $$runs -ne $(1) ] || [ $$agreed -lt $(3) ]; then \
		rm -f $$data/$(5)_*.dat; echo "power_cut: FAIL"; exit 1; fi; \
	for job in $$(seq 0 $$(( $(2) - 1 ))); do echo $$data/$(5)_$$job.dat; done > $$data/$(5).expected; \
	echo "power_cut: PASS"
endef

POWER_CUT_TRIALS ?= 2000
POWER_CUT_JOBS ?= 3
POWER_CUT_NEED ?= 1990

power-cut: $(TOP_BUILD)/small/Vtb_psb_top
	$(call power_cut_run,$(POWER_CUT_TRIALS),$(POWER_CUT_JOBS),$(POWER_CUT_NEED),40,power_cut)

# 50 of the power cuts on fixed seeds, every one must agree
TOP_TESTS += top-power_cut_short
.PHONY: top-power_cut_short
top-power_cut_short: $(TOP_BUILD)/small/Vtb_psb_top
	$(call power_cut_run,50,3,50,60,power_cut_short)

measure-dump: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,measure_dump,large,33,+timeout=12000000)

# Resume of the full-size dump after a power cut, at the read time of
# measure-dump (40 cycles) and at 8,000 cycles (25 us), near an SLC page read
measure-resume: measure-resume-fast measure-resume-slc

measure-resume-fast: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,measure_resume,large,33,+timeout=40000000)

measure-resume-slc: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,measure_resume_slc,large,33,+timeout=150000000)

# Capacitor health test and event log
TOP_HEALTH_TESTS := health health_fault health_reset log_dump log_cases log_irq
TOP_TESTS += $(addprefix top-,$(TOP_HEALTH_TESTS))
.PHONY: $(addprefix top-,$(TOP_HEALTH_TESTS))

top-health: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,health,small,61,+timeout=600000)

top-health_fault: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,health_fault,small,62,+timeout=1000000)

top-health_reset: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,health_reset,small,63,+timeout=200000)

top-log_dump: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,log_dump,small,64,+timeout=2000000)

top-log_cases: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,log_cases,small,65,+timeout=300000)

top-log_irq: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,log_irq,small,66,+timeout=2000000)

# Interrupts of the dump, chain and resume events, and power returns up to
# the freeze of a dump
TOP_TESTS += top-log_irq_more top-repeat_freeze_return top-repeat_idle_return
.PHONY: top-log_irq_more top-repeat_freeze_return top-repeat_idle_return

top-log_irq_more: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,log_irq_more,small,67,+timeout=8000000)

top-repeat_freeze_return: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,repeat_freeze_return,small,68,+timeout=6000000)

top-repeat_idle_return: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,repeat_idle_return,small,69,+timeout=6000000)

# Phase budgets that run out, and the configuration range checks
TOP_BUDGET_TESTS := budget_shed budget_quiesce budget_drain budget_journal budget_seal budget_edges \
	budget_return range_checks
TOP_TESTS += $(addprefix top-,$(TOP_BUDGET_TESTS)) top-large_budget_drain
.PHONY: $(addprefix top-,$(TOP_BUDGET_TESTS)) top-large_budget_drain

top-budget_shed: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,budget_shed,small,71,+timeout=3000000)

top-budget_quiesce: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,budget_quiesce,small,72,+timeout=3000000)

top-budget_drain: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,budget_drain,small,73,+timeout=6000000)

top-budget_journal: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,budget_journal,small,74,+timeout=6000000)

top-budget_seal: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,budget_seal,small,75,+timeout=6000000)

top-budget_edges: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,budget_edges,small,76,+timeout=20000000)

top-budget_return: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,budget_return,small,77,+timeout=12000000)

top-range_checks: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,range_checks,small,78,+timeout=400000)

top-large_budget_drain: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_budget_drain,large,79,+timeout=12000000)
# Review cases of the DRAM port after reset and of requests meeting at the
# freeze or at a fault in IDLE
TOP_TESTS += top-reset_stale_reads top-freeze_refusal top-freeze_journal_cut top-chain_write_fault \
	top-large_first_tie
.PHONY: top-reset_stale_reads top-freeze_refusal top-freeze_journal_cut top-chain_write_fault \
	top-large_first_tie

top-reset_stale_reads: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,reset_stale_reads,small,70,+timeout=3000000)

top-freeze_refusal: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,freeze_refusal,small,71,+timeout=2000000)

top-freeze_journal_cut: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,freeze_journal_cut,small,74,+timeout=8000000)

top-chain_write_fault: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,chain_write_fault,small,72,+timeout=8000000)

top-large_first_tie: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_first_tie,large,73,+timeout=8000000)

# Resume read order behind page reads, and read statuses with the fail bit
TOP_TESTS += top-resume_read_order
.PHONY: top-resume_read_order

top-resume_read_order: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,resume_read_order,small,82,+timeout=2000000)

# JOURNAL budgets that run out before the first journal page
TOP_TESTS += top-budget_journal_early
.PHONY: top-budget_journal_early

top-budget_journal_early: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,budget_journal_early,small,81,+timeout=4000000)

# DRAIN budgets that run out in a repeat dump, among its inherited entries
# and after them
TOP_TESTS += top-budget_repeat_drain
.PHONY: top-budget_repeat_drain

top-budget_repeat_drain: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,budget_repeat_drain,small,80,+timeout=8000000)

# A repeat-dump chain up to the sequence number limit, resumed, and the
# repeat dump one page past it refused
TOP_TESTS += top-full_chain
.PHONY: top-full_chain

top-full_chain: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,full_chain,large,84,+timeout=60000000)

# JOURNAL budgets that run out while a journal page is read from DRAM
TOP_TESTS += top-budget_journal_read top-large_budget_journal_read
.PHONY: top-budget_journal_read top-large_budget_journal_read

top-budget_journal_read: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,budget_journal_read,small,84,+timeout=6000000)

top-large_budget_journal_read: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_budget_journal_read,large,85,+timeout=8000000)

# A JOURNAL budget that runs out in the cycle a journal page would be issued
TOP_TESTS += top-budget_journal_issue
.PHONY: top-budget_journal_issue

top-budget_journal_issue: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,budget_journal_issue,small,86,+timeout=4000000)

# Parallel resume walk: dies side by side, fixed read order per die, stops,
# copy orders, throttled decoders, fall-back, blocks listed twice and the
# pass bounds
TOP_WALK_TESTS := large_walk_parallel large_walk_order large_stop_at_take large_copy_orders \
	large_copy_adjacent large_slots_throttled large_fallback_inflight large_listed_twice large_walk_bound
TOP_TESTS += $(addprefix top-,$(TOP_WALK_TESTS)) top-small_walk_parallel
.PHONY: $(addprefix top-,$(TOP_WALK_TESTS)) top-small_walk_parallel

top-large_walk_parallel: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_walk_parallel,large,91,+timeout=3000000)

top-large_walk_order: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_walk_order,large,92,+timeout=3000000)

top-large_stop_at_take: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_stop_at_take,large,93,+timeout=4000000)

top-large_copy_orders: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_copy_orders,large,94,+timeout=4000000)

top-large_copy_adjacent: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_copy_adjacent,large,100,+timeout=8000000)

top-large_slots_throttled: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_slots_throttled,large,95,+timeout=4000000)

top-large_fallback_inflight: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_fallback_inflight,large,96,+timeout=3000000)

top-large_listed_twice: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_listed_twice,large,97,+timeout=3000000)

top-large_walk_bound: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_walk_bound,large,98,+timeout=6000000)

top-small_walk_parallel: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,small_walk_parallel,small,99,+timeout=3000000)

# The full-size dump resumed at 8,000 cycles with its scan list die by die
# and shuffled, and the small build's full-size figure
TOP_MEASURE += measure-resume-order measure-resume-small
.PHONY: measure-resume-order measure-resume-small

measure-resume-order: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,measure_resume_order,large,33,+timeout=40000000)

measure-resume-small: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,measure_resume_small,small,33,+timeout=40000000)

# Read retry: levels and their words, trailers, seal copies and pages
# recovered or lost, retry off, a stop in a retry and one in the seal
# check's retry, the registers, a disturbed erased page, shifted failed
# programs, a heavily drifted scan, torn pages on every die, two read
# times, a default-level copy kept against a lower shifted one, a kept seal
# copy replaced in the second round, and dies with several drifted blocks
TOP_RETRY_TESTS := retry_levels retry_trailer retry_seal retry_exhaust retry_off retry_stop retry_seal_stop retry_regs \
	retry_disturbed_erased retry_failed_program retry_read_times retry_default_kept retry_seal_replaced \
	retry_drifted_entries
TOP_RETRY_LARGE_TESTS := retry_heavy retry_torn_pages
TOP_TESTS += $(addprefix top-,$(TOP_RETRY_TESTS) $(TOP_RETRY_LARGE_TESTS))
.PHONY: $(addprefix top-,$(TOP_RETRY_TESTS) $(TOP_RETRY_LARGE_TESTS))

top-retry_levels: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,retry_levels,small,101,+timeout=3000000)

top-retry_trailer: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,retry_trailer,small,102,+timeout=3000000)

top-retry_seal: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,retry_seal,small,103,+timeout=3000000)

top-retry_exhaust: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,retry_exhaust,small,104,+timeout=3000000)

top-retry_off: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,retry_off,small,105,+timeout=3000000)

top-retry_stop: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,retry_stop,small,106,+timeout=3000000)

top-retry_seal_stop: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,retry_seal_stop,small,113,+timeout=3000000)

top-retry_regs: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,retry_regs,small,107,+timeout=3000000)

top-retry_disturbed_erased: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,retry_disturbed_erased,small,108,+timeout=3000000)

top-retry_failed_program: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,retry_failed_program,small,109,+timeout=3000000)

top-retry_read_times: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,retry_read_times,small,110,+timeout=8000000)

top-retry_heavy: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,retry_heavy,large,111,+timeout=20000000)

top-retry_torn_pages: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,retry_torn_pages,large,112,+timeout=20000000)

top-retry_default_kept: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,retry_default_kept,small,114,+timeout=3000000)

top-retry_seal_replaced: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,retry_seal_replaced,small,115,+timeout=3000000)

top-retry_drifted_entries: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,retry_drifted_entries,small,116,+timeout=3000000)

# The full-size dump resumed at 8,000 cycles with a quarter of its blocks
# drifted, and power cuts resumed with retry on and drifted blocks
TOP_MEASURE += measure-resume-drift power-cut-drift
.PHONY: measure-resume-drift power-cut-drift

measure-resume-drift: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,measure_resume_drift,large,33,+timeout=150000000)

POWER_CUT_DRIFT_TRIALS ?= 300
POWER_CUT_DRIFT_NEED ?= 298

power-cut-drift: $(TOP_BUILD)/small/Vtb_psb_top
	$(call power_cut_run,$(POWER_CUT_DRIFT_TRIALS),$(POWER_CUT_JOBS),$(POWER_CUT_DRIFT_NEED),140,power_cut_drift,+retry_drift)

# ARM against a fault qualified while it waits for the pool total, and APB
# transfers whose access phase meets a reset
TOP_COMMAND_TESTS := arm_fault_wait apb_reset_cross
TOP_TESTS += $(addprefix top-,$(TOP_COMMAND_TESTS))
.PHONY: $(addprefix top-,$(TOP_COMMAND_TESTS))

top-arm_fault_wait: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,arm_fault_wait,small,125,+timeout=3000000)

top-apb_reset_cross: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,apb_reset_cross,small,126,+timeout=200000)

# Journal tails whose end lies just behind the start, ARM right behind the
# writes that change the pool total, and the outputs in the cycle a reset
# falls in traffic
TOP_PORT_TESTS := journal_tail arm_after_write reset_outputs
TOP_TESTS += $(addprefix top-,$(TOP_PORT_TESTS)) top-large_arm_after_write
.PHONY: $(addprefix top-,$(TOP_PORT_TESTS)) top-large_arm_after_write

top-journal_tail: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,journal_tail,small,121,+timeout=3000000)

top-arm_after_write: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,arm_after_write,small,122,+timeout=400000)

top-reset_outputs: $(TOP_BUILD)/small/Vtb_psb_top
	$(call top_run,reset_outputs,small,123,+timeout=2000000)

top-large_arm_after_write: $(TOP_BUILD)/large/Vtb_psb_top
	$(call top_run,large_arm_after_write,large,124,+timeout=400000)
