# ============================================================================
# tb.mk
# Distance-to-fault testbench build and case targets
# ============================================================================

VERILATOR ?= verilator
PYTHON    ?= python3
BUILD     ?= build

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
DTF_TB_DIR       := dv/dtf/tb
DTF_TB_CASE_DIR  := dv/tests/cases/dtf
DTF_TB_OUT       := $(BUILD)/dtf_tb
DTF_TB_RESULTS   := $(BUILD)/results
DTF_TB_CHECK     := dv/dtf/model/check_dtf.py
DTF_TB_RTL_LIST  ?= $(DTF_F)
DTF_TB_CHECKERS  ?= $(wildcard dv/dtf/checkers/*.sv)
DTF_TB_SOURCES   := dv/tb/tnx_tb_pkg.sv \
                    dv/tb/tnx_tb_axil_master.sv \
                    dv/tb/tnx_tb_axi_mem.sv \
                    $(DTF_TB_DIR)/tnx_dtf_tb_lite.sv \
                    $(DTF_TB_DIR)/tnx_dtf_tb_trace.sv \
                    $(DTF_TB_DIR)/tnx_dtf_tb_top.sv
DTF_TB_DEPENDS    = $(DTF_TB_SOURCES) $(DTF_TB_DIR)/tnx_dtf_tb_commands.svh $(DTF_TB_CHECKERS) \
                    $(DTF_TB_RTL_LIST) $(wildcard rtl/tnx_dtf*.v rtl/tnx_dtf*.vh)

# Random initial state on a fixed seed; checkers and assertions always on
DTF_TB_VFLAGS    := --binary --timing --assert -Wno-fatal -j 2 \
                    --x-assign unique --x-initial unique \
                    --top-module tnx_dtf_tb_top -I$(DTF_TB_DIR) -Irtl --timescale 1ps/1ps \
                    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"
DTF_TB_RUNFLAGS  := +verilator+rand+reset+2

# ----------------------------------------------------------------------------
# Builds, one per AXI4 address width
# ----------------------------------------------------------------------------
# The cases run on a build with line and cover point coverage, so that one
# run of a case serves both make test and make coverage. The cover points
# join the checkers when they sit among them.
DTF_TB_COVER      := $(firstword $(wildcard dv/dtf/checkers/tnx_dtf_cover.sv) dv/dtf/coverage/tnx_dtf_cover.sv)
DTF_TB_COV_VFLAGS := --coverage-line --coverage-user +define+TNX_COVERAGE

$(DTF_TB_OUT)/obj_a%/Vtnx_dtf_tb_top: $(DTF_TB_DEPENDS) $(DTF_TB_COVER) dv/dtf/tb/tb.mk
	@mkdir -p $(DTF_TB_OUT)/obj_a$*
	$(VERILATOR) $(DTF_TB_VFLAGS) $(DTF_TB_COV_VFLAGS) -GAXI_ADDR_W=$* -Mdir $(DTF_TB_OUT)/obj_a$* \
	    -f $(DTF_TB_RTL_LIST) $(sort $(DTF_TB_CHECKERS) $(DTF_TB_COVER)) $(DTF_TB_SOURCES) \
	    > $(DTF_TB_OUT)/obj_a$*/build.log 2>&1 \
	    || { tail -40 $(DTF_TB_OUT)/obj_a$*/build.log; exit 1; }

.PHONY: tb-build-dtf
tb-build-dtf: $(DTF_TB_OUT)/obj_a40/Vtnx_dtf_tb_top $(DTF_TB_OUT)/obj_a33/Vtnx_dtf_tb_top

# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------
# Each case runs the bench, then the checker on its trace. The simulator
# seed follows the case's own `seed` line, and a case that names `addrw 33`
# runs on the build with a 33-bit AXI4 address.
DTF_TB_CASES := $(sort $(basename $(notdir $(wildcard $(DTF_TB_CASE_DIR)/*.cmd))))
TOP_TESTS    += $(addprefix test-dtf-,$(DTF_TB_CASES))

# Address widths and seeds are read once, in one pass over the case files
DTF_TB_CASE_FILES := $(wildcard $(DTF_TB_CASE_DIR)/*.cmd)
DTF_TB_SETTINGS   := $(if $(DTF_TB_CASE_FILES),$(shell awk \
                         'match($$0, /^[[:space:]]*(addrw|seed)[[:space:]]+[0-9]+/) { \
                          split(substr($$0, RSTART, RLENGTH), word, /[[:space:]]+/); \
                          key = (word[1] == "" ? word[2] : word[1]); value = (word[1] == "" ? word[3] : word[2]); \
                          name = FILENAME; sub(/.*\//, "", name); sub(/\.cmd$$/, "", name); \
                          if (!seen[name, key]++) print key ":" name "=" value }' $(DTF_TB_CASE_FILES)))

dtf_tb_addrw = $(or $(patsubst addrw:$(1)=%,%,$(filter addrw:$(1)=%,$(DTF_TB_SETTINGS))),40)
dtf_tb_seed  = $(or $(patsubst seed:$(1)=%,%,$(filter seed:$(1)=%,$(DTF_TB_SETTINGS))),1)

# The run of a case is kept in verdict.txt, PASS or FAIL with its reason, and
# is made again when its build, its case file or this file changes. make test
# removes every verdict first, through the list that the Makefile clears, so
# it runs each case afresh, and make coverage then merges those runs. The
# trace checker runs in test-dtf-<case> on every call, and also after a
# failed run, so that its errors reach the result file.
DTF_TB_TIMEOUT  := 3600
DTF_TB_VERDICTS  = $(foreach case,$(DTF_TB_CASES),$(DTF_TB_OUT)/$(case)/verdict.txt)
TB_VERDICTS     += $(DTF_TB_VERDICTS)

define DTF_TB_RUN_RULE
$(DTF_TB_OUT)/$(1)/verdict.txt: $(DTF_TB_OUT)/obj_a$(call dtf_tb_addrw,$(1))/Vtnx_dtf_tb_top $(DTF_TB_CASE_DIR)/$(1).cmd dv/dtf/tb/tb.mk
	@rm -rf $(DTF_TB_OUT)/$(1)
	@mkdir -p $(DTF_TB_OUT)/$(1)
	@status=0; \
	timeout $(DTF_TB_TIMEOUT) $(DTF_TB_OUT)/obj_a$(call dtf_tb_addrw,$(1))/Vtnx_dtf_tb_top $(DTF_TB_RUNFLAGS) \
	    +verilator+seed+$(call dtf_tb_seed,$(1)) \
	    +verilator+coverage+file+$(DTF_TB_OUT)/$(1)/coverage.dat \
	    +cmd=$(DTF_TB_CASE_DIR)/$(1).cmd +out=$(DTF_TB_OUT)/$(1) \
	    > $(DTF_TB_OUT)/$(1)/sim.log 2>&1 || status=$$$$?; \
	verdict=$$$$(grep -E '^(PASS|FAIL)' $(DTF_TB_OUT)/$(1)/sim.log | tail -1); \
	if [ $$$$status -eq 0 ] && [ "$$$$verdict" = "PASS" ]; then \
	    echo PASS > $$@.part; \
	else \
	    reason="$$$${verdict:-$$$$(grep -m1 -E '%Error|%Fatal|Assertion' $(DTF_TB_OUT)/$(1)/sim.log)}"; \
	    echo "FAIL $$$${reason:-simulation ended with status $$$$status}" > $$@.part; \
	fi; \
	mv $$@.part $$@
endef

define DTF_TB_CASE_RULE
.PHONY: test-dtf-$(1)
test-dtf-$(1): $(DTF_TB_OUT)/$(1)/verdict.txt
	@mkdir -p $(DTF_TB_RESULTS)
	@rm -f $(DTF_TB_OUT)/$(1)/check.log
	@status=0; reason=""; \
	run=$$$$(head -n 1 $(DTF_TB_OUT)/$(1)/verdict.txt); \
	if [ "$$$$run" != "PASS" ]; then \
	    reason="$$$${run#FAIL }"; \
	    reason="$$$${reason:-unreadable run verdict}"; \
	fi; \
	$(PYTHON) $(DTF_TB_CHECK) $(DTF_TB_CASE_DIR)/$(1).cmd $(DTF_TB_OUT)/$(1) \
	    > $(DTF_TB_OUT)/$(1)/check.log 2>&1 || status=$$$$?; \
	check=$$$$(tail -1 $(DTF_TB_OUT)/$(1)/check.log); \
	if [ -z "$$$$reason" ] && { [ $$$$status -ne 0 ] || [ "$$$$check" != "PASS" ]; }; then \
	    reason="checker: $$$${check:-no verdict, status $$$$status}"; \
	fi; \
	if [ -z "$$$$reason" ]; then \
	    { echo PASS; grep -E '^cycles ' $(DTF_TB_OUT)/$(1)/sim.log; \
	      grep -E '^figure ' $(DTF_TB_OUT)/$(1)/check.log; } > $(DTF_TB_RESULTS)/dtf-$(1).txt; \
	    echo "PASS dtf-$(1)"; \
	else \
	    { echo FAIL; echo "$$$$reason"; grep -E '^cycles ' $(DTF_TB_OUT)/$(1)/sim.log; \
	      grep -m 20 -E '^ERROR' $(DTF_TB_OUT)/$(1)/sim.log; \
	      grep -m 20 -E '^(error|figure) ' $(DTF_TB_OUT)/$(1)/check.log; } \
	      > $(DTF_TB_RESULTS)/dtf-$(1).txt; \
	    echo "FAIL dtf-$(1): $$$$reason"; exit 1; \
	fi
endef

$(foreach case,$(DTF_TB_CASES),$(eval $(call DTF_TB_RUN_RULE,$(case))))
$(foreach case,$(DTF_TB_CASES),$(eval $(call DTF_TB_CASE_RULE,$(case))))

.PHONY: test-dtf
test-dtf: $(addprefix test-dtf-,$(DTF_TB_CASES))
