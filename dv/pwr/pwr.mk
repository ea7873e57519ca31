# Power monitor unit test: the health test divider

PWR_BUILD := $(BUILD)/pwr
PWR_VERILATOR := $(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal --x-assign unique \
	--x-initial unique --timescale 1ns/1ps --top-module tb_psb_pwrmon_div

UNIT_TESTS += test-pwr-div
.PHONY: test-pwr-div

# Build and run in one recipe, so that a failed build still ends in the FAIL line.
test-pwr-div:
	@mkdir -p $(PWR_BUILD); rm -f $(PWR_BUILD)/div/Vtb_psb_pwrmon_div; status=0; \
	if ! $(PWR_VERILATOR) --Mdir $(PWR_BUILD)/div $(RTL)/psb_pwrmon_div.sv \
		dv/pwr/tb_psb_pwrmon_div.sv > $(PWR_BUILD)/div.build.log 2>&1; then \
		grep -m 10 '%Error' $(PWR_BUILD)/div.build.log; \
		echo "build failed, log in $(PWR_BUILD)/div.build.log"; status=1; \
	else \
		$(PWR_BUILD)/div/Vtb_psb_pwrmon_div +verilator+rand+reset+2 +verilator+seed+3 \
			+verilator+quiet $(SIM_ARGS) > $(PWR_BUILD)/div.log 2>&1; rc=$$?; \
		grep -v '^- ' $(PWR_BUILD)/div.log; \
		if [ $$rc -ne 0 ] || ! grep -q '^tb_psb_pwrmon_div: PASS' $(PWR_BUILD)/div.log; then \
			status=1; fi; \
	fi; \
	if [ $$status -eq 0 ]; then echo "test-pwr-div: PASS"; \
	else echo "test-pwr-div: FAIL (logs in $(PWR_BUILD))"; exit 1; fi
