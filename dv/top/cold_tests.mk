# Read after Verilator's makefile of the top-level testbench when TOP_TEST_OPT=0

# Files that hold nothing but the testbench's initial processes, which are
# the tests with their tasks inlined, compile like Verilator's slow code. They
# are about three quarters of the C++, and at -Os a single file takes minutes.
close := )
cold_tests := $(shell awk '/^[A-Za-z].*[$(close)] [{]$$/ { \
	seen[FILENAME] = 1; if ($$0 !~ /_eval_initial__TOP__tb_psb_top__Vtiming/) hot[FILENAME] = 1 } \
	END { for (name in seen) if (!(name in hot)) { sub(/[.]cpp$$/, ".o", name); print name } }' \
	$(addsuffix .cpp,$(VM_FAST)))

$(cold_tests): private OPT_FAST := $(OPT_SLOW)
$(cold_tests): private VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
$(cold_tests): $(VK_PCH_H).slow.gch
