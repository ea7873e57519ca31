# ASAP7 layout of the large build, block by block (outside CI)

PNR_WORK = $(abspath $(BUILD))/pnr
PNR_CORES ?= 4

# The flow runs in the build folder so that nothing it writes lands here.
PNR_FLOW = mkdir -p $(PNR_WORK) && TMPDIR=/tmp $(MAKE) --no-print-directory -C $(PNR_WORK) \
	-f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_WORK) \
	NUM_CORES=$(PNR_CORES)


UNIT ?= $(PNR_BLOCKS)

.PHONY: pnr pnr-check

# Every block is taken through to the routed design and its abstract, in
# the order given, and a block that fails does not stop the ones after it.
# The check then fails on any block that did not finish or does not meet
# the sign-off rules.
pnr:
	@for block in $(UNIT); do \
	  case " $(PNR_BLOCKS) " in *" $$block "*) ;; *) echo "pnr: $$block is not in syn/blocks.mk"; exit 1;; esac; \
	  $(PNR_FLOW) PNR_UNIT=$$block finish generate_abstract || echo "pnr: $$block did not finish"; \
	done
	$(PYTHON) syn/pnr_check.py $(PNR_WORK) $(UNIT)

pnr-check:
	$(PYTHON) syn/pnr_check.py $(PNR_WORK) $(UNIT)
