# ============================================================================
# unit.mk
# tnx_dtf_post bench against the NumPy reference
# ============================================================================

DTF_POST_BUILD   := $(BUILD)/dtf_post
DTF_POST_SIM     := $(DTF_POST_BUILD)/obj/Vtb_dtf_post
DTF_POST_SOURCES := rtl/tnx_fifo.v rtl/tnx_db_atan_rom.v rtl/tnx_db_log2_rom.v rtl/tnx_db_cordic.v \
                    rtl/tnx_db_log.v rtl/tnx_dtf_post.v dv/checkers/tnx_fifo_checker.sv \
                    dv/dtf/checkers/tnx_dtf_post_checker.sv dv/unit/dtf_post/tb_dtf_post.sv
DTF_POST_MODEL   := dv/unit/dtf_post/post_model.py

# Test name, seed, percent of input gaps and of output stalls
DTF_POST_CASES   := random:15:20:20 edge:17:10:30 rate:19:0:0

DTF_POST_TESTS   := $(foreach case,$(DTF_POST_CASES),test-dtf-post-$(word 1,$(subst :, ,$(case))))
UNIT_TESTS       += $(DTF_POST_TESTS)

.PHONY: $(DTF_POST_TESTS)

# A failed build leaves no binary, and every bench test then reports FAIL
$(DTF_POST_SIM): $(DTF_POST_SOURCES) rtl/tnx_defs.vh rtl/tnx_dtf_defs.vh dv/unit/dtf_post/unit.mk
	@mkdir -p $(DTF_POST_BUILD)
	@rm -f $(DTF_POST_SIM)
	-$(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --x-initial unique --timescale 1ns/1ps \
	    +incdir+rtl --top-module tb_dtf_post -Mdir $(DTF_POST_BUILD)/obj -o Vtb_dtf_post \
	    $(DTF_POST_SOURCES) > $(DTF_POST_BUILD)/build.log 2>&1

define DTF_POST_TEST_RULE
test-dtf-post-$(1): $(DTF_POST_SIM)
	@mkdir -p $(BUILD)/results
	@log=$(DTF_POST_BUILD)/$(1).log; result=$(BUILD)/results/dtf-post-$(1).txt; \
	stim=$(DTF_POST_BUILD)/$(1)_stim.txt; out=$(DTF_POST_BUILD)/$(1)_out.txt; rm -f $$$$out $$$$result; \
	if [ ! -x $(DTF_POST_SIM) ]; then \
	    printf 'FAIL\nbuild failed, see $(DTF_POST_BUILD)/build.log\n' > $$$$result; exit 1; \
	fi; \
	if ! $(PYTHON) $(DTF_POST_MODEL) gen --mode $(1) --seed $(2) --out $$$$stim; then \
	    printf 'FAIL\nstimulus generation failed\n' > $$$$result; exit 1; \
	fi; \
	timeout 900 $(DTF_POST_SIM) +verilator+seed+$(2) +verilator+rand+reset+2 +stim=$$$$stim +out=$$$$out \
	    +gap=$(3) +stall=$(4) > $$$$log 2>&1; status=$$$$?; \
	if [ $$$$status -ne 0 ] || grep -q -e '%Error' -e 'Assertion failed' -e 'WATCHDOG' $$$$log $$$$out; then \
	    { echo FAIL; grep -m5 -e '%Error' -e 'Assertion' -e 'WATCHDOG' $$$$log || echo "exit status $$$$status"; } > $$$$result; \
	    exit 1; \
	fi; \
	$(PYTHON) $(DTF_POST_MODEL) check --mode $(1) --seed $(2) --out $$$$out --result $$$$result \
	    > $(DTF_POST_BUILD)/$(1)_check.log 2>&1 || { head -n 1 $$$$result 2>/dev/null | grep -qx FAIL || \
	    printf 'FAIL\nreference check did not run\n' > $$$$result; exit 1; }
endef

$(foreach case,$(DTF_POST_CASES),$(eval $(call DTF_POST_TEST_RULE,$(word 1,$(subst :, ,$(case))),$(word 2,$(subst :, ,$(case))),$(word 3,$(subst :, ,$(case))),$(word 4,$(subst :, ,$(case))))))

# ----------------------------------------------------------------------------
# Chain: prep samples and kernel through an exact convolution into post
# ----------------------------------------------------------------------------
# The prep chain test runs first and leaves its output for the bins. Its
# failure fails this test too.
DTF_POST_TESTS += test-dtf-post-chain
UNIT_TESTS     += test-dtf-post-chain

.PHONY: test-dtf-post-chain

# The chain takes the prep bench's chain output, so it runs after that case
test-dtf-post-chain: $(DTF_POST_SIM) test-dtf-prep-chain
	@mkdir -p $(BUILD)/results
	@result=$(BUILD)/results/dtf-post-chain.txt; log=$(DTF_POST_BUILD)/chain.log; \
	stim=$(DTF_POST_BUILD)/chain_stim.txt; out=$(DTF_POST_BUILD)/chain_out.txt; \
	prep_out=$(BUILD)/dtf_prep/chain_out.txt; rm -f $$out $$result; \
	if ! head -n 1 $(BUILD)/results/dtf-prep-chain.txt 2>/dev/null | grep -qx PASS; then \
	    printf 'FAIL\nprep chain run did not pass\n' > $$result; exit 1; \
	fi; \
	if [ ! -x $(DTF_POST_SIM) ]; then \
	    printf 'FAIL\nbuild failed, see $(DTF_POST_BUILD)/build.log\n' > $$result; exit 1; \
	fi; \
	if ! $(PYTHON) $(DTF_POST_MODEL) gen --mode chain --prep-seed 3 --prep-out $$prep_out --out $$stim; then \
	    printf 'FAIL\nbins from the prep output could not be formed\n' > $$result; exit 1; \
	fi; \
	timeout 900 $(DTF_POST_SIM) +verilator+seed+23 +verilator+rand+reset+2 +stim=$$stim +out=$$out \
	    +gap=10 +stall=10 > $$log 2>&1; status=$$?; \
	if [ $$status -ne 0 ] || grep -q -e '%Error' -e 'Assertion failed' -e 'WATCHDOG' $$log $$out; then \
	    { echo FAIL; grep -m5 -e '%Error' -e 'Assertion' -e 'WATCHDOG' $$log || echo "exit status $$status"; } > $$result; \
	    exit 1; \
	fi; \
	$(PYTHON) $(DTF_POST_MODEL) check --mode chain --prep-seed 3 --prep-out $$prep_out --out $$out \
	    --result $$result > $(DTF_POST_BUILD)/chain_check.log 2>&1 || { head -n 1 $$result 2>/dev/null | \
	    grep -qx FAIL || printf 'FAIL\nreference check did not run\n' > $$result; exit 1; }
