# ============================================================================
# coverage.mk
# RTL line, branch and cover point coverage
# ============================================================================

VERILATOR          ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
PYTHON             ?= python3
BUILD              ?= build

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
# The bench sources, flags and case helpers come from dv/tb/tb.mk, which must
# be included before this file.
COV_OUT       := $(BUILD)/coverage
COV_CASE_DIR  := dv/tests/cases
COV_CASES     := $(sort $(basename $(notdir $(wildcard $(COV_CASE_DIR)/*.cmd))))
COV_TIMEOUT   := 3600
COV_TARGET    := 90
COV_VFLAGS     = $(TB_VFLAGS) --coverage-line --coverage-user +define+TNX_COVERAGE
COV_MAKE      := $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))

.PHONY: coverage coverage-build coverage-runs

# ----------------------------------------------------------------------------
# Top target
# ----------------------------------------------------------------------------
# Builds go one at a time, because each already compiles with two jobs.
coverage:
	@rm -rf $(COV_OUT)/runs $(COV_OUT)/annotated $(COV_OUT)/merged.dat $(COV_OUT)/coverage.txt
	@$(COV_MAKE) -j1 coverage-build
	-@$(COV_MAKE) -k -j2 coverage-runs
	$(PYTHON) dv/coverage/cov_report.py --runs $(COV_OUT)/runs --out $(COV_OUT) \
	    --exclusions dv/coverage/exclusions.txt --target $(COV_TARGET) \
	    --readme README.md --tool $(VERILATOR_COVERAGE) $(COV_CASES)

coverage-build: $(COV_OUT)/obj_n1/Vtnx_tb_top $(COV_OUT)/obj_n4/Vtnx_tb_top

coverage-runs: $(addprefix cov-run-,$(COV_CASES))

# ----------------------------------------------------------------------------
# Instrumented builds
# ----------------------------------------------------------------------------
$(COV_OUT)/obj_n%/Vtnx_tb_top: $(TB_DEPENDS) dv/coverage/coverage.mk
	$(if $(TB_VFLAGS),,@echo "coverage: dv/tb/tb.mk is not included"; exit 1)
	@mkdir -p $(COV_OUT)/obj_n$*
	$(VERILATOR) $(COV_VFLAGS) -GNINST=$* -Mdir $(COV_OUT)/obj_n$* \
	    -f $(TB_RTL_LIST) $(TB_CHECKERS) $(TB_SOURCES) \
	    > $(COV_OUT)/obj_n$*/build.log 2>&1 \
	    || { tail -40 $(COV_OUT)/obj_n$*/build.log; exit 1; }

# ----------------------------------------------------------------------------
# Case runs
# ----------------------------------------------------------------------------
# A run counts when the bench printed PASS and exited with 0. The record
# checker is left to the test targets.
define COV_CASE_RULE
.PHONY: cov-run-$(1)
cov-run-$(1):
	@rm -rf $(COV_OUT)/runs/$(1)
	@mkdir -p $(COV_OUT)/runs/$(1)
	@status=0; \
	timeout $(COV_TIMEOUT) $(COV_OUT)/obj_n$(call tb_ninst,$(1))/Vtnx_tb_top $(TB_RUNFLAGS) \
	    +verilator+seed+$(call tb_seed,$(1)) \
	    +verilator+coverage+file+$(COV_OUT)/runs/$(1)/coverage.dat \
	    +cmd=$(COV_CASE_DIR)/$(1).cmd +out=$(COV_OUT)/runs/$(1) \
	    > $(COV_OUT)/runs/$(1)/sim.log 2>&1 || status=$$$$?; \
	verdict=$$$$(grep -E '^(PASS|FAIL)' $(COV_OUT)/runs/$(1)/sim.log | tail -1); \
	if [ $$$$status -eq 0 ] && [ "$$$$verdict" = "PASS" ]; then \
	    echo PASS > $(COV_OUT)/runs/$(1)/verdict.txt; \
	else \
	    echo "FAIL $$$${verdict:-status $$$$status}" > $(COV_OUT)/runs/$(1)/verdict.txt; \
	fi; \
	echo "coverage run $(1): $$$$(cat $(COV_OUT)/runs/$(1)/verdict.txt)"
endef

$(foreach case,$(COV_CASES),$(eval $(call COV_CASE_RULE,$(case))))
