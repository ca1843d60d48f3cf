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
synth: synth-dtf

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
	set -o pipefail; TOP=$(DTF_TOP) SYN_WORK=$(DTF_SYN_WORK) FLOW_HOME=$(FLOW_HOME) sta -no_init -exit syn/sta.tcl \
	    | tee $(DTF_SYN_WORK)/timing.rpt
	TOP=$(DTF_TOP) NETLIST=$(DTF_SYN_WORK)/results/asap7/$(DTF_TOP)/base/1_2_yosys.v \
	    REPORT=$(DTF_SYN_WORK)/breakdown.rpt FLOW_HOME=$(FLOW_HOME) $(YOSYS) -q -c syn/breakdown.tcl
	sort -k2 -n -r $(DTF_SYN_WORK)/breakdown.rpt

# ----------------------------------------------------------------------------
# Gate-level case and reset test of the netlist (outside CI)
# ----------------------------------------------------------------------------
# The recipes are those of dv/gate/gate.mk. The case also runs on the RTL,
# and its trace must be identical to the netlist's, cycles included.
GATE_DTF_NETLIST       ?= $(DTF_SYN_WORK)/results/asap7/$(DTF_TOP)/base/1_2_yosys.v
GATE_DTF_CASE          ?= subst_clip
GATE_DTF_PARTS         ?= 4
GATE_DTF_OUT           := $(BUILD)/gate-dtf
GATE_DTF_COPY          := $(GATE_DTF_OUT)/tnx_dtf_netlist.v
GATE_DTF_FLAT          := $(GATE_DTF_OUT)/tnx_dtf_flat.v
GATE_DTF_SPLIT         := $(GATE_DTF_OUT)/split
GATE_DTF_MODELS        := $(GATE_MACROS)
GATE_DTF_RESET_DEFINES := -DTNX_GATE_DTF

# The top keeps its name and gets back its address width parameter, at the
# value it was synthesized with, because the bench and the bound port
# checker set it.
GATE_DTF_EDIT           = s/^module tnx_dtf\(/module tnx_dtf \#(parameter AXI_ADDR_W = 40) (/
GATE_DTF_EDITED         = ^module tnx_dtf \#\(parameter AXI_ADDR_W = 40\) \(

# Of the bound checkers only the port checker binds to ports alone
GATE_DTF_CHECKERS       = dv/dtf/checkers/tnx_dtf_axi_checker.sv
GATE_DTF_VFLAGS         = $(DTF_TB_VFLAGS) --build-jobs $(GATE_JOBS)
GATE_DTF_SOURCES        = $(GATE_DTF_MODELS) $(GATE_DTF_FLAT) $(GATE_DTF_CHECKERS) $(DTF_TB_SOURCES)
GATE_DTF_BENCH          = $(GATE_DTF_OUT)/obj_case/Vtnx_dtf_tb_top
GATE_DTF_CASE_FILE      = $(DTF_TB_CASE_DIR)/$(GATE_DTF_CASE).cmd
GATE_DTF_RUNFLAGS       = $(DTF_TB_RUNFLAGS) +verilator+seed+$(call dtf_tb_seed,$(GATE_DTF_CASE))
GATE_DTF_CHECKER        = $(DTF_TB_CHECK)
GATE_DTF_RTL            = $(DTF_TB_OUT)/$(GATE_DTF_CASE)

# The interrupt level traced at cycle 0 comes from the random initial state,
# which the RTL and the netlist draw for different variables. Both traces
# therefore give the level after the first reset edge as one line.
GATE_DTF_TRACE          = awk '$$1 == "I" && $$2 <= 1 { level = $$3; next } \
                               { if (level != "") { print "I 1 " level; level = "" } print }'
GATE_DTF_COMPARE        = rtl=$(GATE_DTF_RTL)/trace.log; gate=$(GATE_DTF_OUT)/$(GATE_DTF_CASE)/trace.log; \
                          if [ ! -s $$rtl ]; then \
                              reason="no trace of the RTL run in $(GATE_DTF_RTL)"; \
                          elif diff <($(GATE_DTF_TRACE) $$rtl) <($(GATE_DTF_TRACE) $$gate) \
                              > $(GATE_DTF_OUT)/$(GATE_DTF_CASE)/compare.log 2>&1; then \
                              note="trace identical to the RTL run ($$(head -n 1 $(GATE_DTF_RTL)/verdict.txt)), $$(wc -l < $$gate) lines"; \
                          else \
                              reason="trace differs from the RTL run in $$(grep -c '^[<>]' $(GATE_DTF_OUT)/$(GATE_DTF_CASE)/compare.log) lines (compare.log)"; \
                          fi

.PHONY: gate-check-dtf gate-case-check-dtf gate-case-dtf gate-reset-dtf

gate-check-dtf:
	$(call gate_check,GATE_DTF,synth-dtf)

$(GATE_DTF_COPY): gate-check-dtf
	$(call gate_copy,GATE_DTF)

$(GATE_DTF_FLAT): $(GATE_DTF_COPY)
	$(call gate_convert,GATE_DTF)

$(GATE_DTF_BENCH): $(GATE_DTF_FLAT) $(GATE_DTF_MODELS) $(GATE_DTF_CHECKERS) $(DTF_TB_SOURCES) \
                   $(DTF_TB_DIR)/tnx_dtf_tb_commands.svh | gate-case-check-dtf
	$(call gate_verilate,GATE_DTF)

gate-case-check-dtf:
	@test -f $(GATE_DTF_CASE_FILE) || { echo "gate: no case $(GATE_DTF_CASE)"; exit 1; }
	@test "$(call dtf_tb_addrw,$(GATE_DTF_CASE))" = 40 || { echo "gate: $(GATE_DTF_CASE) needs a $(call dtf_tb_addrw,$(GATE_DTF_CASE))-bit address, the netlist has 40"; exit 1; }

gate-case-dtf: $(GATE_DTF_BENCH) $(GATE_DTF_RTL)/verdict.txt
	$(call gate_case_run,GATE_DTF)

$(GATE_DTF_OUT)/reset/tnx_gate_reset.vvp: $(GATE_DTF_COPY) $(GATE_DTF_MODELS) $(GATE_RESET_TB)
	$(call gate_reset_build,GATE_DTF)

gate-reset-dtf: $(GATE_DTF_OUT)/reset/tnx_gate_reset.vvp
	$(call gate_reset_run,GATE_DTF)
