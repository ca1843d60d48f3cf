# ============================================================================
# unit.mk
# tnx_dtf_prep bench against the NumPy reference
# ============================================================================

DTF_PREP_BUILD   := $(BUILD)/dtf_prep
DTF_PREP_SIM     := $(DTF_PREP_BUILD)/obj/Vtb_dtf_prep
DTF_PREP_SOURCES := rtl/tnx_fifo.v rtl/tnx_ram_sp.v rtl/tnx_sincos_rom.v rtl/tnx_sincos.v \
                    rtl/tnx_dtf_window_rom.v rtl/tnx_dtf_exp_rom.v rtl/tnx_dtf_window.v rtl/tnx_dtf_window_log_rom.v \
                    rtl/tnx_dtf_window_log.v rtl/tnx_dtf_kernel.v \
                    rtl/tnx_dtf_prep.v \
                    dv/checkers/tnx_fifo_checker.sv dv/dtf/checkers/tnx_dtf_prep_checker.sv \
                    dv/unit/dtf_prep/tb_dtf_prep.sv
DTF_PREP_MODEL   := dv/unit/dtf_prep/prep_model.py

# Test name, seed, percent of input gaps and of output stalls
DTF_PREP_CASES   := random:5:20:20 edge:7:10:30 rate:9:0:0 chain:3:10:10 window:11:10:10 tables:0:0:0

DTF_PREP_TESTS   := $(foreach case,$(DTF_PREP_CASES),test-dtf-prep-$(word 1,$(subst :, ,$(case))))
UNIT_TESTS       += $(DTF_PREP_TESTS)

.PHONY: $(DTF_PREP_TESTS)

# A failed build leaves no binary, and every bench test then reports FAIL
$(DTF_PREP_SIM): $(DTF_PREP_SOURCES) rtl/tnx_defs.vh rtl/tnx_dtf_defs.vh dv/unit/dtf_prep/unit.mk
	@mkdir -p $(DTF_PREP_BUILD)
	@rm -f $(DTF_PREP_SIM)
	-$(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --x-initial unique --timescale 1ns/1ps \
	    +incdir+rtl --top-module tb_dtf_prep -Mdir $(DTF_PREP_BUILD)/obj -o Vtb_dtf_prep \
	    $(DTF_PREP_SOURCES) > $(DTF_PREP_BUILD)/build.log 2>&1

# The generated tables must match their generator and meet 2^-17
test-dtf-prep-tables:
	@mkdir -p $(BUILD)/results
	@result=$(BUILD)/results/$(@:test-%=%).txt; rm -f $$result; \
	if ! $(PYTHON) rtl/gen/gen_dtf_tables.py --check --out-dir rtl --report $$result > /dev/null; then \
	    head -n 1 $$result 2>/dev/null | grep -qx FAIL || printf 'FAIL\ngenerator did not run\n' > $$result; \
	    echo "$@: FAIL"; exit 1; \
	fi; \
	echo "$@: PASS"

define DTF_PREP_TEST_RULE
test-dtf-prep-$(1): $(DTF_PREP_SIM)
	@mkdir -p $(BUILD)/results
	@log=$(DTF_PREP_BUILD)/$(1).log; result=$(BUILD)/results/dtf-prep-$(1).txt; \
	stim=$(DTF_PREP_BUILD)/$(1)_stim.txt; out=$(DTF_PREP_BUILD)/$(1)_out.txt; rm -f $$$$out $$$$result; \
	if [ ! -x $(DTF_PREP_SIM) ]; then \
	    printf 'FAIL\nbuild failed, see $(DTF_PREP_BUILD)/build.log\n' > $$$$result; exit 1; \
	fi; \
	if ! $(PYTHON) $(DTF_PREP_MODEL) gen --mode $(1) --seed $(2) --out $$$$stim; then \
	    printf 'FAIL\nstimulus generation failed\n' > $$$$result; exit 1; \
	fi; \
	timeout 900 $(DTF_PREP_SIM) +verilator+seed+$(2) +verilator+rand+reset+2 +stim=$$$$stim +out=$$$$out \
	    +gap=$(3) +stall=$(4) > $$$$log 2>&1; status=$$$$?; \
	if [ $$$$status -ne 0 ] || grep -q -e '%Error' -e 'Assertion failed' -e 'WATCHDOG' $$$$log $$$$out; then \
	    { echo FAIL; grep -m5 -e '%Error' -e 'Assertion' -e 'WATCHDOG' $$$$log || echo "exit status $$$$status"; } > $$$$result; \
	    exit 1; \
	fi; \
	$(PYTHON) $(DTF_PREP_MODEL) check --mode $(1) --seed $(2) --out $$$$out --result $$$$result \
	    > $(DTF_PREP_BUILD)/$(1)_check.log 2>&1 || { head -n 1 $$$$result 2>/dev/null | grep -qx FAIL || \
	    printf 'FAIL\nreference check did not run\n' > $$$$result; exit 1; }
endef

$(foreach case,$(filter-out tables:%,$(DTF_PREP_CASES)),$(eval $(call DTF_PREP_TEST_RULE,$(word 1,$(subst :, ,$(case))),$(word 2,$(subst :, ,$(case))),$(word 3,$(subst :, ,$(case))),$(word 4,$(subst :, ,$(case))))))
