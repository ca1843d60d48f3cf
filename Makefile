# ============================================================================
# Makefile
# Lint, elaboration, tests and synthesis of Tayberry-NEXT
# ============================================================================

SHELL     := /bin/bash
BUILD     ?= build
PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
JOBS      ?= 2
RTL_F     := rtl/tnx_top.f
FLOW_HOME ?= /opt/orfs/flow
TOP       := tnx_top

export TMPDIR := /tmp

UNIT_TESTS :=
TOP_TESTS  :=

include $(wildcard dv/unit/*/unit.mk)
-include dv/tb/tb.mk
-include dv/tb/soak.mk
-include dv/model/model.mk
-include dv/coverage/coverage.mk
-include dv/formal/formal.mk
-include dv/mutants/mutants.mk
-include dv/gate/gate.mk
-include syn/pnr.mk

.PHONY: all lint elab test tests-run clean

all: lint elab test

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on the shipped build
# ----------------------------------------------------------------------------
MACRO_MODELS := $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_2048x39.v \
                $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_64x256.sv

# The synthesis build swaps in the SRAM macros. SPECIFYIGN is off because the
# PDK's macro models carry specify blocks that Verilator does not simulate.
lint:
	$(VERILATOR) --lint-only -Wall rtl/lint/tnx_waivers.vlt -f $(RTL_F) --top-module $(TOP)
	$(SLANG) -f $(RTL_F) --top $(TOP) -Wextra --error-limit 50
	$(VERILATOR) --lint-only -Wall -Wno-SPECIFYIGN -DTNX_SYNTH_MACROS rtl/lint/tnx_waivers.vlt \
	    rtl/lint/tnx_macros.vlt -f $(RTL_F) rtl/tnx_ram_macro.v $(MACRO_MODELS) --top-module $(TOP)
	$(SLANG) -DTNX_SYNTH_MACROS -f $(RTL_F) rtl/tnx_ram_macro.v $(MACRO_MODELS) --top $(TOP) \
	    -Wextra --error-limit 50

# ----------------------------------------------------------------------------
# Elaboration: no latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: clean"

# ----------------------------------------------------------------------------
# Tests: unit benches and top-level cases, then one summary line
# ----------------------------------------------------------------------------
test:
	@mkdir -p $(BUILD)/results
	@rm -f $(BUILD)/results/*.txt
	-@$(MAKE) --no-print-directory -k -j$(JOBS) tests-run
	$(PYTHON) dv/summary.py --results $(BUILD)/results --readme README.md $(UNIT_TESTS) $(TOP_TESTS)

tests-run: $(UNIT_TESTS) $(TOP_TESTS)

clean:
	rm -rf $(BUILD)

# ----------------------------------------------------------------------------
# Synthesis and pre-placement timing (outside CI)
# ----------------------------------------------------------------------------
SYN_FILES := $(abspath $(shell awk '/^-f /{while ((getline line < $$2) > 0) if (line !~ /^\+/) print line; next} !/^\+/{print}' $(RTL_F)) rtl/tnx_ram_macro.v)
SYN_WORK  := $(abspath $(BUILD)/syn)

.PHONY: synth
synth:
	@mkdir -p $(SYN_WORK)
	$(MAKE) -C $(SYN_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	    VERILOG_FILES="$(SYN_FILES)" WORK_HOME=$(SYN_WORK) synth
	SYN_WORK=$(SYN_WORK) FLOW_HOME=$(FLOW_HOME) sta -no_init -exit syn/sta.tcl | tee $(SYN_WORK)/timing.rpt
	NETLIST=$(SYN_WORK)/results/asap7/$(TOP)/base/1_2_yosys.v REPORT=$(SYN_WORK)/breakdown.rpt \
	    FLOW_HOME=$(FLOW_HOME) $(YOSYS) -q -c syn/breakdown.tcl
	sort -k2 -n -r $(SYN_WORK)/breakdown.rpt
