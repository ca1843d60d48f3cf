# ============================================================================
# gate.mk
# Gate-level case and reset test of the netlist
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
GATE_MODELS    := $(GATE_DIR)/tnx_gate_macros.v $(GATE_DIR)/tnx_gate_shell.v
GATE_COPY      := $(GATE_OUT)/tnx_gate_netlist.v
GATE_FLAT      := $(GATE_OUT)/tnx_gate_flat.v
GATE_SIDEBAND  := $(GATE_OUT)/tnx_gate_sideband.sv

# The bound checkers name RTL submodules and signals that the netlist does
# not have, so only the harness's own sideband checker is compiled, taken
# unchanged from its file.
GATE_TB_SOURCES = $(GATE_SIDEBAND) $(TB_SOURCES)
GATE_VFLAGS     = $(TB_VFLAGS) --build-jobs $(GATE_JOBS)

.PHONY: gate-check gate-case-check gate-case gate-reset

gate-check:
	@test -f "$(GATE_NETLIST)" || { echo "gate: netlist $(GATE_NETLIST) not found, run make synth or set GATE_NETLIST"; exit 1; }
	@for f in $(GATE_CELLS) $(GATE_LIBS); do test -f $$f || { echo "gate: PDK file $$f not found, check FLOW_HOME"; exit 1; }; done
	@mkdir -p $(GATE_OUT)

# The copy is replaced only when its text changes, so a rerun does not
# rebuild the simulators.
$(GATE_COPY): gate-check
	@sed -E 's/^module tnx_top([ (#]|$$)/module tnx_gate_netlist\1/' $(GATE_NETLIST) > $@.new
	@grep -Eq '^module tnx_gate_netlist([ (#]|$$)' $@.new || { echo "gate: no module tnx_top in $(GATE_NETLIST)"; rm -f $@.new; exit 1; }
	@cmp -s $@.new $@ && rm -f $@.new || mv $@.new $@

$(GATE_SIDEBAND): dv/checkers/tnx_sched_checker.sv
	@mkdir -p $(GATE_OUT)
	@{ echo '`include "tnx_defs.vh"'; \
	  sed -n '/^module tnx_sched_sideband_checker/,/^endmodule/p' $<; } > $@
	@grep -q '^endmodule' $@ || { echo "gate: sideband checker not found in $<"; rm -f $@; exit 1; }

# ----------------------------------------------------------------------------
# Case on the netlist (Verilator)
# ----------------------------------------------------------------------------
# Verilator did not finish on 475,000 cell instances. Yosys therefore takes
# the cell functions from the Liberty files and replaces every cell by plain
# assignments and flops, module by module, leaving submodules and SRAM macros
# as instances. The netlist is cut into parts at module ends and each part
# is converted by its own Yosys run, because the whole netlist flattened in
# one run passed 8 GB. The top attribute is removed, or flatten would delete
# every module of a part that the top module does not instantiate.
GATE_PARTS        ?= 8
GATE_YOSYS_JOBS   ?= 2
GATE_SPLIT        := $(GATE_OUT)/split
GATE_YOSYS         = $(foreach lib,$(GATE_LIBS),read_liberty -ignore_miss_func $(lib);) \
                     read_verilog $$1.v; \
                     setattr -mod -unset top; \
                     flatten -noscopeinfo; \
                     delete *_ASAP7_75t_R; \
                     opt_clean -purge; \
                     stat; \
                     write_verilog -noattr $$1.flat.v

gate_ninst = $(shell grep -Eqs '^[[:space:]]*ninst[[:space:]]+4\b' $(TB_CASE_DIR)/$(GATE_CASE).cmd && echo 4)

$(GATE_FLAT): $(GATE_COPY)
	@rm -rf $(GATE_SPLIT)
	@mkdir -p $(GATE_SPLIT)
	@echo "gate: converting $(GATE_NETLIST) to assignments and flops"
	@start=$$(date +%s); \
	awk -v parts=$(GATE_PARTS) -v total=$$(wc -l < $<) -v dir=$(GATE_SPLIT) \
	    '{ print > (dir "/part" part + 0 ".v") } /^endmodule/ { part = int(NR * parts / total) }' $<; \
	ls $(GATE_SPLIT)/part*.v | sed 's/\.v$$//' | \
	    xargs -n 1 -P $(GATE_YOSYS_JOBS) sh -c 'TMPDIR=/tmp $(YOSYS) -q -l $$1.log -p "$(GATE_YOSYS)" > /dev/null 2>&1 || { echo "gate: Yosys failed on $$1.v"; tail -20 $$1.log; exit 1; }' sh \
	    || { rm -f $@; exit 1; }; \
	cat $(GATE_SPLIT)/part*.flat.v > $@; \
	before=$$(grep -c '^module ' $<); after=$$(grep -c '^module ' $@); \
	test "$$before" -eq "$$after" || { echo "gate: $$before modules in, $$after out"; rm -f $@; exit 1; }; \
	echo "gate: conversion took $$(( $$(date +%s) - start )) s"

$(GATE_OUT)/obj_case/Vtnx_tb_top: $(GATE_FLAT) $(GATE_SIDEBAND) $(GATE_MODELS) $(TB_SOURCES) \
                                  $(TB_DIR)/tnx_tb_commands.svh | gate-case-check
	@mkdir -p $(GATE_OUT)/obj_case
	@echo "gate: building the case bench on $(GATE_FLAT)"
	@start=$$(date +%s); \
	$(VERILATOR) $(GATE_VFLAGS) -GNINST=1 -Mdir $(GATE_OUT)/obj_case \
	    $(GATE_MODELS) $(GATE_FLAT) $(GATE_TB_SOURCES) \
	    > $(GATE_OUT)/obj_case/build.log 2>&1 \
	    || { tail -40 $(GATE_OUT)/obj_case/build.log; exit 1; }; \
	echo "gate: build took $$(( $$(date +%s) - start )) s"

gate-case-check:
	@test -f $(TB_CASE_DIR)/$(GATE_CASE).cmd || { echo "gate: no case $(GATE_CASE)"; exit 1; }
	@test -z "$(gate_ninst)" || { echo "gate: $(GATE_CASE) needs four instances, the gate bench holds one"; exit 1; }

gate-case: $(GATE_OUT)/obj_case/Vtnx_tb_top
	@mkdir -p $(GATE_OUT)/$(GATE_CASE)
	@rm -f $(GATE_OUT)/$(GATE_CASE)/*.log
	@status=0; reason=""; start=$$(date +%s); \
	timeout 7200 $(GATE_OUT)/obj_case/Vtnx_tb_top $(TB_RUNFLAGS) \
	    +verilator+seed+$(call tb_seed,$(GATE_CASE)) \
	    +cmd=$(TB_CASE_DIR)/$(GATE_CASE).cmd +out=$(GATE_OUT)/$(GATE_CASE) \
	    > $(GATE_OUT)/$(GATE_CASE)/sim.log 2>&1 || status=$$?; \
	wall=$$(( $$(date +%s) - start )); \
	verdict=$$(grep -E '^(PASS|FAIL)' $(GATE_OUT)/$(GATE_CASE)/sim.log | tail -1); \
	if [ $$status -ne 0 ] || [ "$$verdict" != "PASS" ]; then \
	    reason="$${verdict:-$$(grep -m1 -E '%Error|%Fatal|Assertion' $(GATE_OUT)/$(GATE_CASE)/sim.log)}"; \
	    reason="$${reason:-simulation ended with status $$status}"; \
	else \
	    $(PYTHON) dv/model/check_case.py $(TB_CASE_DIR)/$(GATE_CASE).cmd $(GATE_OUT)/$(GATE_CASE) \
	        > $(GATE_OUT)/$(GATE_CASE)/check.log 2>&1 || status=$$?; \
	    check=$$(tail -1 $(GATE_OUT)/$(GATE_CASE)/check.log); \
	    if [ $$status -ne 0 ] || [ "$$check" != "PASS" ]; then \
	        reason="checker: $${check:-no verdict, status $$status}"; \
	    fi; \
	fi; \
	cycles=$$(grep -E '^cycles ' $(GATE_OUT)/$(GATE_CASE)/sim.log); \
	if [ -z "$$reason" ]; then \
	    { echo PASS; echo "$$cycles"; echo "simulation $$wall s"; } > $(GATE_OUT)/gate-case.txt; \
	    echo "PASS gate-case $(GATE_CASE): $$cycles, simulation $$wall s"; \
	else \
	    { echo FAIL; echo "$$reason"; echo "$$cycles"; echo "simulation $$wall s"; \
	      grep -m 20 -E '^ERROR' $(GATE_OUT)/$(GATE_CASE)/sim.log; } > $(GATE_OUT)/gate-case.txt; \
	    echo "FAIL gate-case $(GATE_CASE): $$reason"; exit 1; \
	fi

# ----------------------------------------------------------------------------
# Reset from unknown state (Icarus)
# ----------------------------------------------------------------------------
# Icarus prints one "sorry" line per edge-sensitive ifnone path of the
# sequential cells. Only timing is lost, so the lines stay in the build log.
$(GATE_OUT)/reset/tnx_gate_reset.vvp: $(GATE_COPY) $(GATE_MODELS) $(GATE_DIR)/tnx_gate_reset_tb.v
	@mkdir -p $(GATE_OUT)/reset
	@echo "gate: building the reset bench on $(GATE_NETLIST)"
	@start=$$(date +%s); \
	$(IVERILOG) -g2005 -s tnx_gate_reset_tb -Irtl -o $@ \
	    $(GATE_CELLS) $(GATE_MODELS) $(GATE_COPY) $(GATE_DIR)/tnx_gate_reset_tb.v \
	    > $(GATE_OUT)/reset/build.log 2>&1 \
	    || { grep -v 'sorry: ifnone' $(GATE_OUT)/reset/build.log | tail -40; rm -f $@; exit 1; }; \
	echo "gate: build took $$(( $$(date +%s) - start )) s"

gate-reset: $(GATE_OUT)/reset/tnx_gate_reset.vvp
	@status=0; start=$$(date +%s); \
	timeout 7200 $(VVP) -n $< > $(GATE_OUT)/reset/sim.log 2>&1 || status=$$?; \
	wall=$$(( $$(date +%s) - start )); \
	verdict=$$(grep -E '^(PASS|FAIL)' $(GATE_OUT)/reset/sim.log | tail -1); \
	grep -E '^(reset|idle|cycles):? ' $(GATE_OUT)/reset/sim.log; \
	if [ $$status -ne 0 ] || [ "$$verdict" != "PASS" ]; then \
	    { echo FAIL; echo "$${verdict:-simulation ended with status $$status}"; \
	      grep -m 20 -E '^ERROR' $(GATE_OUT)/reset/sim.log; } > $(GATE_OUT)/gate-reset.txt; \
	    grep -m 20 -E '^ERROR' $(GATE_OUT)/reset/sim.log; \
	    echo "FAIL gate-reset: $${verdict:-simulation ended with status $$status}"; exit 1; \
	fi; \
	{ echo PASS; echo "simulation $$wall s"; } > $(GATE_OUT)/gate-reset.txt; \
	echo "PASS gate-reset, simulation $$wall s"
