# ============================================================================
# unit.mk
# Synthesizer and sine/cosine generator unit tests
# ============================================================================

VERILATOR ?= verilator
PYTHON    ?= python3
BUILD     ?= build

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
DDS_BUILD   := $(BUILD)/dds
DDS_RESULTS := $(BUILD)/results
DDS_RTL     := $(shell cat rtl/tnx_dds.f)
DDS_BENCH   := dv/unit/dds/tb_dds.sv dv/checkers/tnx_dds_checker.sv
DDS_VFLAGS  := --binary --timing --assert -Wno-fatal -j 2 --x-initial unique -Irtl
DDS_PLUS    := +verilator+seed+1 +verilator+rand+reset+2
DDS_TIMEOUT := timeout 900
DDS_BIN     := $(DDS_BUILD)/obj_dds/Vtb_dds
SC_BIN      := $(DDS_BUILD)/obj_sincos/Vtb_sincos

UNIT_TESTS += test-dds-sincos test-dds-sfdr test-dds-ramp test-dds-abort test-dds-random

.PHONY: test-dds-sincos test-dds-sfdr test-dds-ramp test-dds-abort test-dds-random lint-dds

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
# A build failure leaves no binary, and the test that needs it writes FAIL
$(DDS_BUILD)/bench.stamp: $(DDS_RTL) $(DDS_BENCH)
	@mkdir -p $(DDS_BUILD)
	@rm -f $(DDS_BIN)
	@$(VERILATOR) $(DDS_VFLAGS) --top-module tb_dds --Mdir $(DDS_BUILD)/obj_dds -o Vtb_dds \
		$(DDS_BENCH) $(DDS_RTL) > $(DDS_BUILD)/bench_build.log 2>&1 || \
		echo "tb_dds did not build, see $(DDS_BUILD)/bench_build.log"
	@touch $@

$(DDS_BUILD)/sincos.stamp: rtl/tnx_sincos.v rtl/tnx_sincos_rom.v dv/unit/dds/tb_sincos.sv
	@mkdir -p $(DDS_BUILD)
	@rm -f $(SC_BIN)
	@$(VERILATOR) $(DDS_VFLAGS) --top-module tb_sincos --Mdir $(DDS_BUILD)/obj_sincos -o Vtb_sincos \
		dv/unit/dds/tb_sincos.sv rtl/tnx_sincos.v rtl/tnx_sincos_rom.v > $(DDS_BUILD)/sincos_build.log 2>&1 || \
		echo "tb_sincos did not build, see $(DDS_BUILD)/sincos_build.log"
	@touch $@

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# $(1) test name, $(2) bench test, $(3) checker options
define DDS_TEST
	@mkdir -p $(DDS_RESULTS)
	@if [ ! -x $(DDS_BIN) ]; then printf 'FAIL\ntb_dds did not build\n' > $(DDS_RESULTS)/$(1).txt; \
		echo "FAIL $(1)"; exit 1; fi
	@if ! $(DDS_TIMEOUT) $(DDS_BIN) +test=$(2) +log=$(DDS_BUILD)/$(2).log $(DDS_PLUS) \
		> $(DDS_BUILD)/$(2).sim 2>&1; then \
		printf 'FAIL\nsimulation failed or timed out, see $(DDS_BUILD)/$(2).sim\n' > $(DDS_RESULTS)/$(1).txt; \
		tail -5 $(DDS_BUILD)/$(2).sim; echo "FAIL $(1)"; exit 1; fi
	@$(PYTHON) dv/unit/dds/check_dds.py $(3) $(DDS_BUILD)/$(2).log $(DDS_RESULTS)/$(1).txt
endef

test-dds-sfdr: $(DDS_BUILD)/bench.stamp
	$(call DDS_TEST,dds-sfdr,sfdr,--sfdr --min-points 22)

test-dds-ramp: $(DDS_BUILD)/bench.stamp
	$(call DDS_TEST,dds-ramp,ramp,--min-points 16)

test-dds-abort: $(DDS_BUILD)/bench.stamp
	$(call DDS_TEST,dds-abort,abort,--min-points 15)

test-dds-random: $(DDS_BUILD)/bench.stamp
	$(call DDS_TEST,dds-random,random,--min-points 200)

test-dds-sincos: $(DDS_BUILD)/sincos.stamp
	@mkdir -p $(DDS_RESULTS)
	@if [ ! -x $(SC_BIN) ]; then printf 'FAIL\ntb_sincos did not build\n' > $(DDS_RESULTS)/dds-sincos.txt; \
		echo "FAIL dds-sincos"; exit 1; fi
	@if ! $(DDS_TIMEOUT) $(SC_BIN) +dump=$(DDS_BUILD)/sincos.bin $(DDS_PLUS) > $(DDS_BUILD)/sincos.sim 2>&1; then \
		printf 'FAIL\nsimulation failed or timed out, see $(DDS_BUILD)/sincos.sim\n' > $(DDS_RESULTS)/dds-sincos.txt; \
		echo "FAIL dds-sincos"; exit 1; fi
	@$(PYTHON) dv/unit/dds/check_sincos.py $(DDS_BUILD)/sincos.bin $(DDS_RESULTS)/dds-sincos.txt

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint-dds:
	$(VERILATOR) --lint-only -Wall -Irtl --top-module tnx_dds -f rtl/tnx_dds.f
	$(VERILATOR) --lint-only -Wall -Irtl --top-module tnx_sincos rtl/tnx_sincos.v rtl/tnx_sincos_rom.v
