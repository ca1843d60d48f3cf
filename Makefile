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

# Verilator compiles through ccache where it is installed, so that a bench
# rebuilt with few changes, such as a mutant, recompiles only the files whose
# compiler input changed. The cache is kept in the build folder, so a new
# build folder starts with an empty cache.
ifeq ($(origin OBJCACHE),undefined)
OBJCACHE := $(if $(shell command -v ccache 2>/dev/null),ccache)
endif
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export OBJCACHE CCACHE_DIR

UNIT_TESTS :=
TOP_TESTS  :=

include $(wildcard dv/unit/*/unit.mk)
-include dv/tb/tb.mk
-include dv/tb/soak.mk
-include dv/tb/iso.mk
-include dv/model/model.mk
-include dv/coverage/coverage.mk
-include dv/formal/formal.mk
-include dv/mutants/mutants.mk
-include dv/gate/gate.mk
-include syn/pnr.mk
-include dv/dtf/dtf.mk
include dv/dtf/model/budget.mk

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
	@$(MAKE) --no-print-directory $(addprefix lint-size-,$(SIZE_UNITS)) lint-size-faults

# ----------------------------------------------------------------------------
# Elaboration: no latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@$(MAKE) --no-print-directory $(addprefix elab-size-,$(SIZE_UNITS)) elab-size-faults
	@echo "elab: clean"

# ----------------------------------------------------------------------------
# Reduced units: lint and elaboration at the layout sizes
# ----------------------------------------------------------------------------
# Sizes and files come from syn/config.mk. The RAM wrapper keeps its
# behavioural model here, so the macro selection is left out of the files.
SIZE_UNITS  := ctx dds demod vec
SIZE_QUERY   = $(MAKE) --no-print-directory -s -f syn/config.mk UNIT=$(1) \
               --eval 'size-files = $$(filter-out %/tnx_ram_macro.v,$$(VERILOG_FILES))' \
               --eval 'print-%: ; @echo $$($$*)' print-$(2)
SIZE_READ    = params="$$($(call SIZE_QUERY,$(1),UNIT_PARAMETERS))" && \
               files="$$($(call SIZE_QUERY,$(1),size-files))" && \
               { test -n "$$params" -a -n "$$files" || \
                 { echo "syn/config.mk gives no layout size or files for tnx_$(1)"; false; }; } && \
               overrides="$$(printf -- ' -G%s' $$params)"

# One out-of-range value per size parameter, each built at otherwise default
# sizes. Elaboration must stop, and the log must name the parameter's own
# range check, tnx_<unit>_<parameter>_out_of_range.
SIZE_FAULTS := ctx:CONTEXTS=9 dds:LANES=0 demod:CHANNELS=6 demod:BUILT_LANES=0 \
               demod:QUEUE_ENTRIES=3 vec:SLOTS=9
SIZE_FAULT   = for fault in $(SIZE_FAULTS); do \
                   unit=$${fault%%:*}; setting=$${fault\#*:}; name=$${setting%%=*}; \
                   check=tnx_$${unit}_$${name,,}_out_of_range; \
                   log=$(BUILD)/$(1)/fault_$(2)_$${unit}_$${name}.log; \
                   $(call SIZE_READ,$$unit) || exit 1; \
                   if $(3) > $$log 2>&1; then \
                       echo "$(1): $(2) elaborated tnx_$$unit at $$setting"; exit 1; \
                   fi; \
                   grep -q "$$check" $$log || \
                       { echo "$(1): $(2) failed on tnx_$$unit at $$setting without $$check, see $$log"; exit 1; }; \
                   echo "$(1): $(2) stops tnx_$$unit at $$setting ($$check)"; \
               done
FAULT_VERILATOR = $(VERILATOR) --lint-only +incdir+rtl $$files --top-module tnx_$$unit -G$$setting
FAULT_SLANG     = $(SLANG) +incdir+rtl $$files --top tnx_$$unit -G$$setting --error-limit 0
FAULT_YOSYS     = $(YOSYS) -p "read_slang +incdir+rtl $$files --top tnx_$$unit -G$$setting --error-limit 0"

.PHONY: lint-size-faults elab-size-faults
.PHONY: $(addprefix lint-size-,$(SIZE_UNITS)) $(addprefix elab-size-,$(SIZE_UNITS))

$(addprefix lint-size-,$(SIZE_UNITS)): lint-size-%:
	@$(call SIZE_READ,$*) && echo "lint: tnx_$* at $$params" && \
	$(VERILATOR) --lint-only -Wall rtl/lint/tnx_waivers.vlt rtl/lint/tnx_reduced.vlt +incdir+rtl $$files \
	    --top-module tnx_$* $$overrides && \
	$(SLANG) +incdir+rtl $$files --top tnx_$* $$overrides -Wextra --error-limit 50

$(addprefix elab-size-,$(SIZE_UNITS)): elab-size-%:
	@mkdir -p $(BUILD)/elab
	@$(call SIZE_READ,$*) && echo "elab: tnx_$* at $$params" && \
	$(YOSYS) -q -l $(BUILD)/elab/tnx_$*.log \
	    -p "read_slang +incdir+rtl $$files --top tnx_$* $$overrides; hierarchy -check -top tnx_$*; script syn/elab_checks.ys"

lint-size-faults:
	@mkdir -p $(BUILD)/lint
	@$(call SIZE_FAULT,lint,verilator,$(FAULT_VERILATOR))
	@$(call SIZE_FAULT,lint,slang,$(FAULT_SLANG))

elab-size-faults:
	@mkdir -p $(BUILD)/elab
	@$(call SIZE_FAULT,elab,yosys,$(FAULT_YOSYS))

# ----------------------------------------------------------------------------
# Tests: unit benches and top-level cases, then one summary line
# ----------------------------------------------------------------------------
test:
	@mkdir -p $(BUILD)/results
	@rm -f $(BUILD)/results/*.txt $(TB_VERDICTS)
	-@$(MAKE) --no-print-directory -k -j$(JOBS) tests-run
	$(PYTHON) dv/summary.py --results $(BUILD)/results --readme README.md $(UNIT_TESTS) $(TOP_TESTS)

# The top-level cases come first, because their builds and the
# four-instance runs are the longest jobs.
tests-run: $(TOP_TESTS) $(UNIT_TESTS)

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
	set -o pipefail; SYN_WORK=$(SYN_WORK) FLOW_HOME=$(FLOW_HOME) sta -no_init -exit syn/sta.tcl | tee $(SYN_WORK)/timing.rpt
	NETLIST=$(SYN_WORK)/results/asap7/$(TOP)/base/1_2_yosys.v REPORT=$(SYN_WORK)/breakdown.rpt \
	    FLOW_HOME=$(FLOW_HOME) $(YOSYS) -q -c syn/breakdown.tcl
	sort -k2 -n -r $(SYN_WORK)/breakdown.rpt
