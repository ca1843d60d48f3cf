# ============================================================================
# coverage.mk
# RTL line, branch and cover point coverage
# ============================================================================

VERILATOR_COVERAGE ?= verilator_coverage
PYTHON             ?= python3
BUILD              ?= build

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
# The case runs, their build and the case helpers come from dv/tb/tb.mk,
# which must be included before this file. The bench builds every case with
# coverage, so the runs of make test are merged here, and a case whose run
# is missing or out of date is run first.
COV_OUT       := $(BUILD)/coverage
COV_CASES     := $(TB_CASES)
COV_TARGET    := 90
COV_MAKE      := $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))

.PHONY: coverage coverage-runs

# ----------------------------------------------------------------------------
# Top target
# ----------------------------------------------------------------------------
# A run counts when the bench printed PASS and exited with 0. The record
# checker is left to the test targets. A run records a failed case in its
# verdict, so the runs fail only when a build fails, and the target then
# stops before it could merge runs of an older build.
coverage:
	$(if $(TB_COV_VFLAGS),,@echo "coverage: dv/tb/tb.mk is not included"; exit 1)
	@rm -rf $(COV_OUT)/annotated $(COV_OUT)/merged.dat $(COV_OUT)/coverage.txt
	@$(COV_MAKE) -k -j$(JOBS) coverage-runs \
	    || { echo "coverage: a testbench build failed, no run is merged"; exit 1; }
	$(PYTHON) dv/coverage/cov_report.py --runs $(TB_OUT) --out $(COV_OUT) \
	    --exclusions dv/coverage/exclusions.txt --target $(COV_TARGET) \
	    --readme README.md --tool $(VERILATOR_COVERAGE) $(COV_CASES)

coverage-runs: $(foreach case,$(COV_CASES),$(TB_OUT)/$(case)/verdict.txt)
