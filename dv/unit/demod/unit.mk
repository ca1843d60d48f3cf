# ============================================================================
# unit.mk
# Demodulator unit bench targets
# ============================================================================

VERILATOR ?= verilator
PYTHON    ?= python3
BUILD     ?= build

DEMOD_BUILD   := $(BUILD)/demod
DEMOD_RESULTS := $(BUILD)/results
DEMOD_SIM     := $(DEMOD_BUILD)/obj/Vtb_demod
DEMOD_RTL     := $(filter-out +%,$(shell cat rtl/tnx_demod.f))
DEMOD_SOURCES := rtl/tnx_fifo.v rtl/tnx_sincos_rom.v rtl/tnx_sincos.v $(DEMOD_RTL) \
                 dv/checkers/tnx_demod_checker.sv dv/checkers/tnx_demod_queue_checker.sv \
                 dv/unit/demod/tb_demod.sv
DEMOD_TESTS   := accuracy dwell latency overrange cut overflow exact random reset

# Writes a FAIL report when a check stops before writing its own
demod_guard = || { head -n 1 $(DEMOD_RESULTS)/demod-$(1).txt 2>/dev/null | grep -qx FAIL \
                   || printf 'FAIL\ncheck did not complete\n' > $(DEMOD_RESULTS)/demod-$(1).txt; exit 1; }

# ----------------------------------------------------------------------------
# Bench build
# ----------------------------------------------------------------------------
# A failed build leaves no simulator, so every test reports FAIL
$(DEMOD_SIM): $(DEMOD_SOURCES) rtl/tnx_defs.vh rtl/tnx_demod.f
	@mkdir -p $(DEMOD_BUILD)
	@rm -f $@
	-$(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --x-initial unique --timescale 1ns/1ps \
	    -Irtl $(DEMOD_SOURCES) --top-module tb_demod \
	    -Mdir $(DEMOD_BUILD)/obj -o Vtb_demod > $(DEMOD_BUILD)/build.log 2>&1 \
	    || echo "demod bench build failed, see $(DEMOD_BUILD)/build.log"

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
.PHONY: test-demod-window $(addprefix test-demod-,$(DEMOD_TESTS))

test-demod-window:
	@mkdir -p $(DEMOD_RESULTS)
	$(PYTHON) rtl/gen/gen_window_rom.py --check --out rtl/tnx_window_rom.v \
	    --report $(DEMOD_RESULTS)/demod-window.txt $(call demod_guard,window)

$(addprefix test-demod-,$(DEMOD_TESTS)): test-demod-%: $(DEMOD_SIM)
	@mkdir -p $(DEMOD_RESULTS)
	$(PYTHON) dv/unit/demod/demod_test.py --test $* --sim $(DEMOD_SIM) \
	    --work $(DEMOD_BUILD)/$* --report $(DEMOD_RESULTS)/demod-$*.txt $(call demod_guard,$*)

UNIT_TESTS += test-demod-window $(addprefix test-demod-,$(DEMOD_TESTS))
