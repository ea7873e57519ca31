# SymbiYosys proofs of the fence, write-cache lists, checkpoint seal, DRAM
# lane turn and resume read table, and a Verilator run of the first four
# property wrappers

SBY ?= sby
VERILATOR ?= verilator
FORMAL_BUILD := $(BUILD)/formal
FORMAL_SIM_BUILD := $(FORMAL_BUILD)/sim

# A proof takes well under a minute on an idle machine. The limit is generous
# because the Yosys front end slows down badly when the host is loaded.
FORMAL_TIMEOUT ?= 600

# Each proof as name:sby file:task, the longest first so that they start first
# under -j
FORMAL_JOBS := wcq-lists:wcq:lists fence-flow:fence:flow ckpt-cover:ckpt:cover \
	wcq-cover:wcq:cover fence-cover:fence:cover fence-safety:fence:safety ckpt-seal:ckpt:seal \
	fence-reset:fence:reset fq-read-full:fq_read:full rdma-turn:rdma:turn rdma-cover:rdma:cover \
	fq-read:fq_read:dec2 fq-read-dec1:fq_read:dec1 fq-read-cover:fq_read:cover
FORMAL_PROOFS := $(foreach job,$(FORMAL_JOBS),$(firstword $(subst :, ,$(job))))

.PHONY: formal formal-sim $(addprefix formal-,$(FORMAL_PROOFS)) $(addprefix formal-run-,$(FORMAL_PROOFS))

# The proofs run in parallel under the caller's -j. A run never fails make but
# leaves its result line in <proof>.result, so every proof runs even after one
# fails and the summary lists them all.
formal: $(addprefix formal-run-,$(FORMAL_PROOFS))
	@status=0; for proof in $(FORMAL_PROOFS); do \
		line=$$(cat $(FORMAL_BUILD)/$$proof.result 2>/dev/null) || line="formal-$$proof: FAIL (no result)"; \
		echo "$$line"; case "$$line" in "formal-$$proof: PASS"*) ;; *) status=1;; esac; \
	done; \
	if [ $$status -eq 0 ]; then echo "formal: PASS"; else echo "formal: FAIL"; exit 1; fi

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%: formal-run-%
	@grep -q '^formal-$*: PASS' $(FORMAL_BUILD)/$*.result

# sby reads the sources through $$RTL, so it is passed as an absolute path.
$(addprefix formal-run-,$(FORMAL_PROOFS)): formal-run-%:
	@mkdir -p $(FORMAL_BUILD); rm -f $(FORMAL_BUILD)/$*.result; \
	job="$(filter $*:%,$(FORMAL_JOBS))"; rest=$${job#*:}; file=$${rest%%:*}; task=$${rest#*:}; \
	start=$$(date +%s); \
	RTL=$(abspath $(RTL)) timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_BUILD)/$* \
		formal/$$file.sby $$task > $(FORMAL_BUILD)/$*.log 2>&1; rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	result=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(FORMAL_BUILD)/$*.log | tail -1); \
	if [ $$rc -eq 0 ] && [ "$$result" = PASS ]; then \
		line="formal-$*: PASS ($$seconds s)"; \
	else \
		grep -E 'Assert failed|Unreached|ERROR' $(FORMAL_BUILD)/$*.log | sort -u | head -5; \
		line="formal-$*: FAIL ($${result:-no result}, exit $$rc, $$seconds s, log in $(FORMAL_BUILD)/$*.log)"; \
	fi; \
	echo "$$line"; echo "$$line" > $(FORMAL_BUILD)/$*.result

# Verilator run of the wrappers with random legal stimulus. The testbenches
# give their drives a start value where they are declared.
FORMAL_SIM_FLAGS := --binary --timing --assert -j 2 --build-jobs 2 -Wall -Wno-PROCASSINIT \
	--timescale 1ns/1ps $(RTL)/lint_waivers.vlt
FORMAL_SIM_fence := $(RTL)/psb_pkg.sv $(RTL)/psb_fifo.sv $(RTL)/psb_fence.sv
FORMAL_SIM_wcq := $(RTL)/psb_pkg.sv $(RTL)/psb_ram_sp.sv $(RTL)/psb_fifo.sv $(RTL)/psb_wcq_walk.sv \
	$(RTL)/psb_wcq.sv
FORMAL_SIM_ckpt := $(RTL)/psb_pkg.sv $(RTL)/psb_crc_pkg.sv $(RTL)/psb_fifo.sv \
	$(RTL)/psb_ram_1r1w.sv $(RTL)/psb_ckpt_status.sv $(RTL)/psb_ckpt_journal.sv \
	$(RTL)/psb_ckpt_seal.sv $(RTL)/psb_ckpt_chain.sv $(RTL)/psb_ckpt_fill.sv \
	$(RTL)/psb_ckpt_job.sv $(RTL)/psb_ckpt.sv
FORMAL_SIM_rdma := $(RTL)/psb_pkg.sv $(RTL)/psb_fifo.sv $(RTL)/psb_ram_1r1w.sv \
	$(RTL)/psb_rdma_lane.sv $(RTL)/psb_rdma.sv

# Runs as unit:seed:cycles:plusargs. The second fence run resets under traffic,
# and the rdma runs always do.
FORMAL_SIM_RUNS := fence:1:40000: fence:2:40000:+resets wcq:1:60000: wcq:2:60000: \
	ckpt:1:40000: ckpt:2:40000: rdma:1:40000: rdma:2:40000:

formal-sim:
	@mkdir -p $(FORMAL_SIM_BUILD); status=0; \
	for unit in fence wcq ckpt rdma; do \
		rm -f $(FORMAL_SIM_BUILD)/$$unit/Vtb_psb_$${unit}_formal; \
		case $$unit in \
			fence) sources="$(FORMAL_SIM_fence)";; \
			wcq) sources="$(FORMAL_SIM_wcq)";; \
			ckpt) sources="$(FORMAL_SIM_ckpt)";; \
			rdma) sources="$(FORMAL_SIM_rdma)";; \
		esac; \
		if ! $(VERILATOR) $(FORMAL_SIM_FLAGS) --top-module tb_psb_$${unit}_formal \
			--Mdir $(FORMAL_SIM_BUILD)/$$unit $$sources formal/psb_$${unit}_formal.sv \
			formal/tb_psb_$${unit}_formal.sv > $(FORMAL_SIM_BUILD)/$$unit.build.log 2>&1; then \
			grep -m 10 -E '%(Error|Warning)' $(FORMAL_SIM_BUILD)/$$unit.build.log; \
			echo "formal-sim $$unit: build failed, log in $(FORMAL_SIM_BUILD)/$$unit.build.log"; \
			status=1; \
		fi; \
	done; \
	for run in $(FORMAL_SIM_RUNS); do \
		unit=$${run%%:*}; rest=$${run#*:}; seed=$${rest%%:*}; rest=$${rest#*:}; \
		cycles=$${rest%%:*}; extra=$${rest#*:}; \
		binary=$(FORMAL_SIM_BUILD)/$$unit/Vtb_psb_$${unit}_formal; \
		log=$(FORMAL_SIM_BUILD)/$$unit-seed$$seed.log; \
		if [ ! -x $$binary ]; then echo "formal-sim $$unit seed $$seed: not built"; \
			status=1; continue; fi; \
		$$binary +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed +cycles=$$cycles \
			$$extra > $$log 2>&1; rc=$$?; \
		grep -v '^- ' $$log | head -5; \
		if [ $$rc -ne 0 ] || ! grep -q "^tb_psb_$${unit}_formal seed $$seed: PASS" $$log; then \
			echo "formal-sim $$unit seed $$seed: FAIL (log in $$log)"; status=1; fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "formal-sim: PASS"; \
	else echo "formal-sim: FAIL"; exit 1; fi
