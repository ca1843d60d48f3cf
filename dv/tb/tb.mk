# ============================================================================
# tb.mk
# Engine testbench builds and case targets
# ============================================================================

VERILATOR ?= verilator
PYTHON    ?= python3
BUILD     ?= build

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
TB_DIR        := dv/tb
TB_CASE_DIR   := dv/tests/cases
TB_OUT        := $(BUILD)/tb
TB_RESULTS    := $(BUILD)/results
TB_RTL_LIST   ?= rtl/tnx_top.f
TB_RTL_FILES   = $(wildcard rtl/*.v rtl/*.vh rtl/*.f)
TB_CHECKERS    = $(wildcard dv/checkers/*.sv)
TB_SOURCES    := $(TB_DIR)/tnx_tb_pkg.sv \
                 $(TB_DIR)/tnx_tb_axil_master.sv \
                 $(TB_DIR)/tnx_tb_axil_monitor.sv \
                 $(TB_DIR)/tnx_tb_axi_mem.sv \
                 $(TB_DIR)/tnx_tb_axi_monitor.sv \
                 $(TB_DIR)/tnx_tb_plant.sv \
                 $(TB_DIR)/tnx_tb_top.sv
TB_DEPENDS     = $(TB_SOURCES) $(TB_DIR)/tnx_tb_commands.svh $(TB_RTL_FILES) $(TB_CHECKERS)

# Random initial state on a fixed seed; checkers and assertions always on
TB_VFLAGS     := --binary --timing --assert -Wno-fatal -j 2 \
                 --x-assign unique --x-initial unique \
                 --top-module tnx_tb_top -I$(TB_DIR) -Irtl --timescale 1ps/1ps \
                 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"
TB_RUNFLAGS   := +verilator+rand+reset+2

# ----------------------------------------------------------------------------
# Builds, one per instance count
# ----------------------------------------------------------------------------
# The cases run on a build with line and cover point coverage, so that one
# run of a case serves both make test and make coverage.
TB_COV_VFLAGS := --coverage-line --coverage-user +define+TNX_COVERAGE

$(TB_OUT)/obj_n%/Vtnx_tb_top: $(TB_DEPENDS) dv/tb/tb.mk
	@mkdir -p $(TB_OUT)/obj_n$*
	$(VERILATOR) $(TB_VFLAGS) $(TB_COV_VFLAGS) -GNINST=$* -Mdir $(TB_OUT)/obj_n$* \
	    -f $(TB_RTL_LIST) $(TB_CHECKERS) $(TB_SOURCES) \
	    > $(TB_OUT)/obj_n$*/build.log 2>&1 \
	    || { tail -40 $(TB_OUT)/obj_n$*/build.log; exit 1; }

.PHONY: tb-build
tb-build: $(TB_OUT)/obj_n1/Vtnx_tb_top $(TB_OUT)/obj_n4/Vtnx_tb_top

# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------
# A case that names `ninst 4` runs on the four-instance build. The
# simulator seed follows the case's own `seed` line.
TB_CASES      := $(sort $(basename $(notdir $(wildcard $(TB_CASE_DIR)/*.cmd))))
TB_CASE_FILES := $(wildcard $(TB_CASE_DIR)/*.cmd)
TB_CASES_N4   := $(basename $(notdir $(if $(TB_CASE_FILES),$(shell grep -lE '^[[:space:]]*ninst[[:space:]]+4\b' $(TB_CASE_FILES)))))
TB_SEEDS      := $(if $(TB_CASE_FILES),$(shell awk 'match($$0, /^[[:space:]]*seed[[:space:]]+[0-9]+/) && !seen[FILENAME]++ { \
                     seed = substr($$0, RSTART, RLENGTH); sub(/.*[^0-9]/, "", seed); \
                     name = FILENAME; sub(/.*\//, "", name); sub(/\.cmd$$/, "", name); print name "=" seed }' $(TB_CASE_FILES)))

# The four-instance cases run longest, so they are listed first and start
# first under make -j, the longest of them ahead of the others.
TB_LONG       := quad_guards fair_defer_weights fair_defer_high fair_defer_equal quad_dr8_served \
                 quad_iso_ramp quad_iso_steady quad_iso_base_steady quad_iso_base_ramp \
                 ctl_clear_deferrals_meet
TB_ORDER      := $(foreach case,$(TB_LONG),$(filter $(case),$(TB_CASES))) $(filter-out $(TB_LONG),$(TB_CASES_N4)) \
                 $(filter-out $(TB_CASES_N4),$(TB_CASES))
TOP_TESTS     += $(addprefix test-,$(TB_ORDER))

tb_ninst = $(if $(filter $(1),$(TB_CASES_N4)),4,1)
tb_seed  = $(or $(patsubst $(1)=%,%,$(filter $(1)=%,$(TB_SEEDS))),1)

# The run of a case is kept in verdict.txt, PASS or FAIL with its reason, and
# is made again when its build, its case file or this file changes. make test
# removes every verdict first, so it runs each case afresh, and make coverage
# then merges those runs. The record checker runs in test-<case> on every
# call.
TB_VERDICTS    = $(foreach case,$(TB_CASES),$(TB_OUT)/$(case)/verdict.txt)

define TB_RUN_RULE
$(TB_OUT)/$(1)/verdict.txt: $(TB_OUT)/obj_n$(call tb_ninst,$(1))/Vtnx_tb_top $(TB_CASE_DIR)/$(1).cmd dv/tb/tb.mk
	@rm -rf $(TB_OUT)/$(1)
	@mkdir -p $(TB_OUT)/$(1)
	@status=0; \
	timeout 3600 $(TB_OUT)/obj_n$(call tb_ninst,$(1))/Vtnx_tb_top $(TB_RUNFLAGS) \
	    +verilator+seed+$(call tb_seed,$(1)) \
	    +verilator+coverage+file+$(TB_OUT)/$(1)/coverage.dat \
	    +cmd=$(TB_CASE_DIR)/$(1).cmd +out=$(TB_OUT)/$(1) \
	    > $(TB_OUT)/$(1)/sim.log 2>&1 || status=$$$$?; \
	verdict=$$$$(grep -E '^(PASS|FAIL)' $(TB_OUT)/$(1)/sim.log | tail -1); \
	if [ $$$$status -eq 0 ] && [ "$$$$verdict" = "PASS" ]; then \
	    echo PASS > $$@.part; \
	else \
	    reason="$$$${verdict:-$$$$(grep -m1 -E '%Error|%Fatal|Assertion' $(TB_OUT)/$(1)/sim.log)}"; \
	    echo "FAIL $$$${reason:-simulation ended with status $$$$status}" > $$@.part; \
	fi; \
	mv $$@.part $$@
endef

define TB_CASE_RULE
.PHONY: test-$(1)
test-$(1): $(TB_OUT)/$(1)/verdict.txt
	@mkdir -p $(TB_RESULTS)
	@rm -f $(TB_OUT)/$(1)/check.log
	@status=0; reason=""; \
	run=$$$$(head -n 1 $(TB_OUT)/$(1)/verdict.txt); \
	if [ "$$$$run" != "PASS" ]; then \
	    reason="$$$${run#FAIL }"; \
	    reason="$$$${reason:-unreadable run verdict}"; \
	elif [ ! -f dv/model/check_case.py ]; then \
	    reason="record checker dv/model/check_case.py not found"; \
	else \
	    $(PYTHON) dv/model/check_case.py $(TB_CASE_DIR)/$(1).cmd $(TB_OUT)/$(1) \
	        > $(TB_OUT)/$(1)/check.log 2>&1 || status=$$$$?; \
	    check=$$$$(tail -1 $(TB_OUT)/$(1)/check.log); \
	    if [ $$$$status -ne 0 ] || [ "$$$$check" != "PASS" ]; then \
	        reason="checker: $$$${check:-no verdict, status $$$$status}"; \
	    fi; \
	fi; \
	if [ -z "$$$$reason" ]; then \
	    { echo PASS; grep -E '^cycles ' $(TB_OUT)/$(1)/sim.log; } > $(TB_RESULTS)/$(1).txt; \
	    echo "PASS $(1)"; \
	else \
	    { echo FAIL; echo "$$$$reason"; grep -E '^cycles ' $(TB_OUT)/$(1)/sim.log; \
	      grep -m 20 -E '^ERROR' $(TB_OUT)/$(1)/sim.log; } > $(TB_RESULTS)/$(1).txt; \
	    echo "FAIL $(1): $$$$reason"; exit 1; \
	fi
endef

$(foreach case,$(TB_CASES),$(eval $(call TB_RUN_RULE,$(case))))
$(foreach case,$(TB_CASES),$(eval $(call TB_CASE_RULE,$(case))))

# ----------------------------------------------------------------------------
# Cases compared against a reference run
# ----------------------------------------------------------------------------
test-sig_ident_mix:   test-sig_ident_alone
test-quad_ident_mix:  test-quad_ident_alone
test-quad_iso_steady: test-quad_iso_base_steady
test-quad_iso_ramp:   test-quad_iso_base_ramp
test-cal_swap_live:   test-cal_swap_alone
