# ============================================================================
# coverage.mk
# Distance-to-fault line, branch and cover point coverage
# ============================================================================

VERILATOR_COVERAGE ?= verilator_coverage

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
# The runs, their builds and the case list come from dv/dtf/tb/tb.mk, which
# dtf.mk includes before this file. Only rtl/tnx_dtf*.v counts towards the
# figure. The engine cells that the block instantiates get their own row.
DTF_COV_OUT     := $(BUILD)/coverage-dtf
DTF_COV_DIR     := dv/dtf/coverage
DTF_COV_COVER   := $(DTF_TB_COVER)
DTF_COV_TARGET  := 90
DTF_COV_MAKE    := $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))
DTF_COV_REPORT   = $(PYTHON) dv/coverage/cov_report.py --out $(DTF_COV_OUT) \
                   --exclusions $(DTF_COV_DIR)/exclusions.txt --target $(DTF_COV_TARGET) \
                   --readme README.md --tool $(VERILATOR_COVERAGE) --file-list $(DTF_F) \
                   --count 'rtl/tnx_dtf*.v' --cover-file $(DTF_COV_COVER) --test-prefix dtf- \
                   $(DTF_TB_CASES)

.PHONY: coverage-dtf coverage-dtf-runs

coverage: coverage-dtf

# ----------------------------------------------------------------------------
# Runs of make test
# ----------------------------------------------------------------------------
# The bench builds every case with coverage and keeps each run in
# <case>/verdict.txt, so the runs of make test are merged here, and a case
# whose run is missing or out of date is run first. As for the engine, the
# runs fail only when a build fails, and then no run is merged.
coverage-dtf:
	$(if $(DTF_TB_COV_VFLAGS),,@echo "coverage-dtf: dv/dtf/tb/tb.mk is not included"; exit 1)
	@rm -rf $(DTF_COV_OUT)/annotated $(DTF_COV_OUT)/merged.dat $(DTF_COV_OUT)/coverage.txt
	@$(DTF_COV_MAKE) -k -j$(JOBS) coverage-dtf-runs \
	    || { echo "coverage-dtf: a testbench build failed, no run is merged"; exit 1; }
	$(DTF_COV_REPORT) --runs $(DTF_TB_OUT)

coverage-dtf-runs: $(DTF_TB_VERDICTS)
