# ============================================================================
# gate.mk
# Gate-level cases and reset tests of the netlists
# ============================================================================

VERILATOR ?= verilator
IVERILOG  ?= iverilog
YOSYS     ?= yosys
VVP       ?= vvp
PYTHON    ?= python3
BUILD     ?= build
FLOW_HOME ?= /opt/orfs/flow

# ----------------------------------------------------------------------------
# Netlist, cell models and bench
# ----------------------------------------------------------------------------
GATE_NETLIST   ?= $(BUILD)/syn/results/asap7/tnx_top/base/1_2_yosys.v
GATE_CASE      ?= sig_rl_sweep
GATE_JOBS      ?= 2
GATE_DIR       := dv/gate
GATE_OUT       := $(BUILD)/gate
GATE_CELL_DIR  := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS     := $(GATE_CELL_DIR)/asap7sc7p5t_AO_RVT_TT_201020.v \
                  $(GATE_CELL_DIR)/asap7sc7p5t_INVBUF_RVT_TT_201020.v \
                  $(GATE_CELL_DIR)/asap7sc7p5t_OA_RVT_TT_201020.v \
                  $(GATE_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v \
                  $(GATE_CELL_DIR)/asap7sc7p5t_SIMPLE_RVT_TT_201020.v
GATE_LIB_DIR   := $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_LIBS      := $(GATE_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  $(GATE_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  $(GATE_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  $(GATE_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  $(GATE_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
GATE_MACROS    := $(GATE_DIR)/tnx_gate_macros.v
GATE_MODELS    := $(GATE_MACROS) $(GATE_DIR)/tnx_gate_shell.v
GATE_COPY      := $(GATE_OUT)/tnx_gate_netlist.v
GATE_FLAT      := $(GATE_OUT)/tnx_gate_flat.v
GATE_SPLIT     := $(GATE_OUT)/split
GATE_SIDEBAND  := $(GATE_OUT)/tnx_gate_sideband.sv
GATE_RESET_TB  := $(GATE_DIR)/tnx_gate_reset_tb.v

# The netlist's top is renamed, and tnx_gate_shell.v takes its name
GATE_EDIT      = s/^module tnx_top([ (\#]|$$)/module tnx_gate_netlist\1/
GATE_EDITED    = ^module tnx_gate_netlist([ (\#]|$$)

# The bound checkers name RTL submodules and signals that the netlist does
# not have, so only the harness's own sideband checker is compiled, taken
# unchanged from its file.
GATE_TB_SOURCES = $(GATE_SIDEBAND) $(TB_SOURCES)
GATE_VFLAGS     = $(TB_VFLAGS) --build-jobs $(GATE_JOBS) -GNINST=1
GATE_SOURCES    = $(GATE_MODELS) $(GATE_FLAT) $(GATE_TB_SOURCES)
GATE_BENCH      = $(GATE_OUT)/obj_case/Vtnx_tb_top
GATE_CASE_FILE  = $(TB_CASE_DIR)/$(GATE_CASE).cmd
GATE_RUNFLAGS   = $(TB_RUNFLAGS) +verilator+seed+$(call tb_seed,$(GATE_CASE))
GATE_CHECKER    = dv/model/check_case.py

.PHONY: gate-check gate-case-check gate-case gate-reset

# ----------------------------------------------------------------------------
# Shared recipes
# ----------------------------------------------------------------------------
# Each takes the prefix of the variables of one netlist: GATE for the
# engine, GATE_DTF for the distance-to-fault engine.

# Netlist and PDK files present: $(1) prefix, $(2) target that writes it
define gate_check
@test -f "$($(1)_NETLIST)" || { echo "gate: netlist $($(1)_NETLIST) not found, run make $(2) or set $(1)_NETLIST"; exit 1; }
@for f in $(GATE_CELLS) $(GATE_LIBS); do test -f $$f || { echo "gate: PDK file $$f not found, check FLOW_HOME"; exit 1; }; done
@mkdir -p $($(1)_OUT)
endef

# The copy is replaced only when its text changes, so a rerun does not
# rebuild the simulators.
define gate_copy
@sed -E '$($(1)_EDIT)' $($(1)_NETLIST) > $@.new
@grep -Eq '$($(1)_EDITED)' $@.new || { echo "gate: top module not found in $($(1)_NETLIST)"; rm -f $@.new; exit 1; }
@cmp -s $@.new $@ && rm -f $@.new || mv $@.new $@
endef

# Verilator did not finish on 475,000 cell instances. Yosys therefore takes
# the cell functions from the Liberty files and replaces every cell by plain
# assignments and flops, module by module, leaving submodules and SRAM macros
# as instances. The netlist is cut into parts at module ends and each part
# is converted by its own Yosys run, because the whole netlist flattened in
# one run passed 8 GB. The top attribute is removed, or flatten would delete
# every module of a part that the top module does not instantiate. Yosys
# drops parameters that no logic uses, so the top module's edit is made
# again on the result.
GATE_YOSYS_JOBS   ?= 2
GATE_YOSYS         = $(foreach lib,$(GATE_LIBS),read_liberty -ignore_miss_func $(lib);) \
                     read_verilog $$1.v; \
                     setattr -mod -unset top; \
                     flatten -noscopeinfo; \
                     delete *_ASAP7_75t_R; \
                     opt_clean -purge; \
                     stat; \
                     write_verilog -noattr $$1.flat.v

define gate_convert
@rm -rf $($(1)_SPLIT)
@mkdir -p $($(1)_SPLIT)
@echo "gate: converting $($(1)_NETLIST) to assignments and flops"
@start=$$(date +%s); \
awk -v parts=$($(1)_PARTS) -v total=$$(wc -l < $<) -v dir=$($(1)_SPLIT) \
    '{ print > (dir "/part" part + 0 ".v") } /^endmodule/ { part = int(NR * parts / total) }' $<; \
ls $($(1)_SPLIT)/part*.v | sed 's/\.v$$//' | \
    xargs -n 1 -P $(GATE_YOSYS_JOBS) sh -c 'TMPDIR=/tmp $(YOSYS) -q -l $$1.log -p "$(GATE_YOSYS)" > /dev/null 2>&1 || { echo "gate: Yosys failed on $$1.v"; tail -20 $$1.log; exit 1; }' sh \
    || { rm -f $@; exit 1; }; \
cat $($(1)_SPLIT)/part*.flat.v | sed -E '$($(1)_EDIT)' > $@; \
grep -Eq '$($(1)_EDITED)' $@ || { echo "gate: top module lost in the conversion"; rm -f $@; exit 1; }; \
before=$$(grep -c '^module ' $<); after=$$(grep -c '^module ' $@); \
test "$$before" -eq "$$after" || { echo "gate: $$before modules in, $$after out"; rm -f $@; exit 1; }; \
echo "gate: conversion took $$(( $$(date +%s) - start )) s"
endef

define gate_verilate
@mkdir -p $(@D)
@echo "gate: building the case bench on $($(1)_FLAT)"
@start=$$(date +%s); \
$(VERILATOR) $($(1)_VFLAGS) -Mdir $(@D) $($(1)_SOURCES) > $(@D)/build.log 2>&1 \
    || { tail -40 $(@D)/build.log; exit 1; }; \
echo "gate: build took $$(( $$(date +%s) - start )) s"
endef

# The case runs on the netlist and is judged by the case's own checker. A
# prefix that sets $(1)_COMPARE adds a shell step that sets reason when the
# run differs from the RTL and note with what it compared.
define gate_case_run
@mkdir -p $($(1)_OUT)/$($(1)_CASE)
@rm -f $($(1)_OUT)/$($(1)_CASE)/*.log
@status=0; reason=""; note=""; start=$$(date +%s); \
timeout 7200 $($(1)_BENCH) $($(1)_RUNFLAGS) \
    +cmd=$($(1)_CASE_FILE) +out=$($(1)_OUT)/$($(1)_CASE) \
    > $($(1)_OUT)/$($(1)_CASE)/sim.log 2>&1 || status=$$?; \
wall=$$(( $$(date +%s) - start )); \
verdict=$$(grep -E '^(PASS|FAIL)' $($(1)_OUT)/$($(1)_CASE)/sim.log | tail -1); \
if [ $$status -ne 0 ] || [ "$$verdict" != "PASS" ]; then \
    reason="$${verdict:-$$(grep -m1 -E '%Error|%Fatal|Assertion' $($(1)_OUT)/$($(1)_CASE)/sim.log)}"; \
    reason="$${reason:-simulation ended with status $$status}"; \
else \
    $(PYTHON) $($(1)_CHECKER) $($(1)_CASE_FILE) $($(1)_OUT)/$($(1)_CASE) \
        > $($(1)_OUT)/$($(1)_CASE)/check.log 2>&1 || status=$$?; \
    check=$$(tail -1 $($(1)_OUT)/$($(1)_CASE)/check.log); \
    if [ $$status -ne 0 ] || [ "$$check" != "PASS" ]; then \
        reason="checker: $${check:-no verdict, status $$status}"; \
    fi; \
fi; \
$(if $($(1)_COMPARE),if [ -z "$$reason" ]; then $($(1)_COMPARE); fi;) \
cycles=$$(grep -E '^cycles ' $($(1)_OUT)/$($(1)_CASE)/sim.log); \
if [ -z "$$reason" ]; then \
    { echo PASS; echo "$$cycles"; echo "simulation $$wall s"; \
      test -z "$$note" || echo "$$note"; } > $($(1)_OUT)/$@.txt; \
    echo "PASS $@ $($(1)_CASE): $$cycles, simulation $$wall s$${note:+, $$note}"; \
else \
    { echo FAIL; echo "$$reason"; echo "$$cycles"; echo "simulation $$wall s"; \
      grep -m 20 -E '^ERROR' $($(1)_OUT)/$($(1)_CASE)/sim.log; } > $($(1)_OUT)/$@.txt; \
    echo "FAIL $@ $($(1)_CASE): $$reason"; exit 1; \
fi
endef

# Icarus prints one "sorry" line per edge-sensitive ifnone path of the
# sequential cells. Only timing is lost, so the lines stay in the build log.
define gate_reset_build
@mkdir -p $(@D)
@echo "gate: building the reset bench on $($(1)_NETLIST)"
@start=$$(date +%s); \
$(IVERILOG) -g2005 -s tnx_gate_reset_tb -Irtl $($(1)_RESET_DEFINES) -o $@ \
    $(GATE_CELLS) $($(1)_MODELS) $($(1)_COPY) $(GATE_RESET_TB) \
    > $(@D)/build.log 2>&1 \
    || { grep -v 'sorry: ifnone' $(@D)/build.log | tail -40; rm -f $@; exit 1; }; \
echo "gate: build took $$(( $$(date +%s) - start )) s"
endef

define gate_reset_run
@status=0; start=$$(date +%s); \
timeout 7200 $(VVP) -n $< > $(<D)/sim.log 2>&1 || status=$$?; \
wall=$$(( $$(date +%s) - start )); \
verdict=$$(grep -E '^(PASS|FAIL)' $(<D)/sim.log | tail -1); \
grep -E '^(reset|idle|cycles):? ' $(<D)/sim.log; \
if [ $$status -ne 0 ] || [ "$$verdict" != "PASS" ]; then \
    { echo FAIL; echo "$${verdict:-simulation ended with status $$status}"; \
      grep -m 20 -E '^ERROR' $(<D)/sim.log; } > $($(1)_OUT)/$@.txt; \
    grep -m 20 -E '^ERROR' $(<D)/sim.log; \
    echo "FAIL $@: $${verdict:-simulation ended with status $$status}"; exit 1; \
fi; \
{ echo PASS; echo "simulation $$wall s"; } > $($(1)_OUT)/$@.txt; \
echo "PASS $@, simulation $$wall s"
endef

# ----------------------------------------------------------------------------
# Engine netlist
# ----------------------------------------------------------------------------
GATE_PARTS ?= 8

gate-check:
	$(call gate_check,GATE,synth)

$(GATE_COPY): gate-check
	$(call gate_copy,GATE)

$(GATE_SIDEBAND): dv/checkers/tnx_sched_checker.sv
	@mkdir -p $(GATE_OUT)
	@{ echo '`include "tnx_defs.vh"'; \
	  sed -n '/^module tnx_sched_sideband_checker/,/^endmodule/p' $<; } > $@
	@grep -q '^endmodule' $@ || { echo "gate: sideband checker not found in $<"; rm -f $@; exit 1; }

$(GATE_FLAT): $(GATE_COPY)
	$(call gate_convert,GATE)

# ----------------------------------------------------------------------------
# Case on the netlist (Verilator)
# ----------------------------------------------------------------------------
gate_ninst = $(shell grep -Eqs '^[[:space:]]*ninst[[:space:]]+4\b' $(GATE_CASE_FILE) && echo 4)

$(GATE_BENCH): $(GATE_FLAT) $(GATE_SIDEBAND) $(GATE_MODELS) $(TB_SOURCES) \
               $(TB_DIR)/tnx_tb_commands.svh | gate-case-check
	$(call gate_verilate,GATE)

gate-case-check:
	@test -f $(GATE_CASE_FILE) || { echo "gate: no case $(GATE_CASE)"; exit 1; }
	@test -z "$(gate_ninst)" || { echo "gate: $(GATE_CASE) needs four instances, the gate bench holds one"; exit 1; }

gate-case: $(GATE_BENCH)
	$(call gate_case_run,GATE)

# ----------------------------------------------------------------------------
# Reset from unknown state (Icarus)
# ----------------------------------------------------------------------------
$(GATE_OUT)/reset/tnx_gate_reset.vvp: $(GATE_COPY) $(GATE_MODELS) $(GATE_RESET_TB)
	$(call gate_reset_build,GATE)

gate-reset: $(GATE_OUT)/reset/tnx_gate_reset.vvp
	$(call gate_reset_run,GATE)
