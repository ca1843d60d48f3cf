# ============================================================================
# unit.mk
# Unit tests of the distance-to-fault registers and memory sides
# ============================================================================

DTF_REGS_BUILD   := $(BUILD)/dtf_regs
DTF_REGS_SIM     := $(DTF_REGS_BUILD)/obj/Vtb_dtf_regs
DTF_REGS_SOURCES := rtl/tnx_fifo.v rtl/tnx_ctx_div.v rtl/tnx_dtf_regs_queue.v rtl/tnx_dtf_regs.v \
                    rtl/tnx_dtf_fetch.v rtl/tnx_dtf_wr.v dv/checkers/tnx_fifo_checker.sv \
                    dv/dtf/checkers/tnx_dtf_regs_checker.sv dv/dtf/checkers/tnx_dtf_fetch_checker.sv \
                    dv/dtf/checkers/tnx_dtf_wr_checker.sv dv/unit/dtf_regs/tb_dtf_regs.sv

# Test name, seed and number of random jobs
DTF_REGS_CASES   := regs:11:0 checks:13:0 queue:17:0 traffic:19:40 fast:23:40 errors:29:60 abort:31:40 rate:37:0 reset:41:12

DTF_REGS_TESTS   := $(foreach case,$(DTF_REGS_CASES),test-dtf-regs-$(word 1,$(subst :, ,$(case))))
UNIT_TESTS       += $(DTF_REGS_TESTS)

.PHONY: $(DTF_REGS_TESTS)

# A failed build leaves no binary, and every test then reports FAIL
$(DTF_REGS_SIM): $(DTF_REGS_SOURCES) rtl/tnx_dtf_defs.vh dv/unit/dtf_regs/unit.mk
	@mkdir -p $(DTF_REGS_BUILD)
	@rm -f $(DTF_REGS_SIM)
	-$(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --x-initial unique --timescale 1ns/1ps \
	    +incdir+rtl --top-module tb_dtf_regs -Mdir $(DTF_REGS_BUILD)/obj -o Vtb_dtf_regs \
	    $(DTF_REGS_SOURCES) > $(DTF_REGS_BUILD)/build.log 2>&1

define DTF_REGS_TEST_RULE
test-dtf-regs-$(1): $(DTF_REGS_SIM)
	@mkdir -p $(BUILD)/results
	@log=$(DTF_REGS_BUILD)/$(1).log; result=$(BUILD)/results/dtf-regs-$(1).txt; \
	if [ ! -x $(DTF_REGS_SIM) ]; then \
	    printf 'FAIL\nbuild failed, see $(DTF_REGS_BUILD)/build.log\n' > $$$$result; exit 1; \
	fi; \
	timeout 600 $(DTF_REGS_SIM) +verilator+seed+$(2) +verilator+rand+reset+2 \
	    +test=$(1) +jobs=$(3) > $$$$log 2>&1; status=$$$$?; \
	figures=$$$$(grep -m1 '^figures:' $$$$log); \
	if [ $$$$status -eq 0 ] && grep -q '^TEST PASS' $$$$log && ! grep -q -e '%Error' -e 'Assertion failed' $$$$log; then \
	    printf 'PASS\n%s\nseed $(2), $(3) random jobs\n' "$$$$figures" > $$$$result; \
	else \
	    { echo FAIL; grep -m5 -e '^ERROR' -e '%Error' -e 'Assertion' -e '^TEST' $$$$log || echo "exit status $$$$status, no verdict"; } > $$$$result; \
	    exit 1; \
	fi
endef

$(foreach case,$(DTF_REGS_CASES),$(eval $(call DTF_REGS_TEST_RULE,$(word 1,$(subst :, ,$(case))),$(word 2,$(subst :, ,$(case))),$(word 3,$(subst :, ,$(case))))))
