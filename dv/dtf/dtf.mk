# ============================================================================
# dtf.mk
# Distance-to-fault engine: lint, elaboration and its test folders
# ============================================================================

DTF_TOP    := tnx_dtf
DTF_F      := rtl/tnx_dtf.f
DTF_MACROS := $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_2048x39.v

-include dv/dtf/tb/tb.mk
-include dv/dtf/formal/formal.mk
-include dv/dtf/coverage/coverage.mk

.PHONY: lint-dtf elab-dtf

lint: lint-dtf
elab: elab-dtf

# ----------------------------------------------------------------------------
# Lint: shipped build and synthesis build with the SRAM macros
# ----------------------------------------------------------------------------
lint-dtf:
	$(VERILATOR) --lint-only -Wall rtl/lint/tnx_waivers.vlt -f $(DTF_F) --top-module $(DTF_TOP)
	$(SLANG) -f $(DTF_F) --top $(DTF_TOP) -Wextra --error-limit 50
	$(VERILATOR) --lint-only -Wall -Wno-SPECIFYIGN -DTNX_SYNTH_MACROS rtl/lint/tnx_waivers.vlt \
	    rtl/lint/tnx_macros.vlt -f $(DTF_F) rtl/tnx_ram_macro.v $(DTF_MACROS) --top-module $(DTF_TOP)
	$(SLANG) -DTNX_SYNTH_MACROS -f $(DTF_F) rtl/tnx_ram_macro.v $(DTF_MACROS) --top $(DTF_TOP) \
	    -Wextra --error-limit 50

# ----------------------------------------------------------------------------
# Elaboration: no latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------
elab-dtf:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/tnx_dtf.log \
	    -p "read_slang -f $(DTF_F) --top $(DTF_TOP); hierarchy -check -top $(DTF_TOP); script syn/elab_checks.ys"
	@echo "elab: tnx_dtf clean"

# ----------------------------------------------------------------------------
# Synthesis and pre-placement timing (outside CI)
# ----------------------------------------------------------------------------
# The hierarchy is kept so the breakdown can give each unit's share.
DTF_SYN_WORK := $(abspath $(BUILD)/syn-dtf)

.PHONY: synth-dtf
synth-dtf:
	@mkdir -p $(DTF_SYN_WORK)
	$(MAKE) -C $(DTF_SYN_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	    UNIT=dtf SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=400 WORK_HOME=$(DTF_SYN_WORK) synth
	TOP=$(DTF_TOP) SYN_WORK=$(DTF_SYN_WORK) FLOW_HOME=$(FLOW_HOME) sta -no_init -exit syn/sta.tcl \
	    | tee $(DTF_SYN_WORK)/timing.rpt
	TOP=$(DTF_TOP) NETLIST=$(DTF_SYN_WORK)/results/asap7/$(DTF_TOP)/base/1_2_yosys.v \
	    REPORT=$(DTF_SYN_WORK)/breakdown.rpt FLOW_HOME=$(FLOW_HOME) $(YOSYS) -q -c syn/breakdown.tcl
	sort -k2 -n -r $(DTF_SYN_WORK)/breakdown.rpt
