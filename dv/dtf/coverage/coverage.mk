# ============================================================================
# coverage.mk
# Distance-to-fault line, branch and cover point coverage
# ============================================================================

VERILATOR_COVERAGE ?= verilator_coverage

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
# The bench sources, flags and case list come from dv/dtf/tb/tb.mk, which
# dtf.mk includes before this file. Only rtl/tnx_dtf*.v counts towards the
# figure. The engine cells that the block instantiates get their own row.
# The cover points join the bench's checkers when they sit among them.
DTF_COV_OUT     := $(BUILD)/coverage-dtf
DTF_COV_DIR     := dv/dtf/coverage
DTF_COV_COVER   := $(firstword $(wildcard dv/dtf/checkers/tnx_dtf_cover.sv) $(DTF_COV_DIR)/tnx_dtf_cover.sv)
DTF_COV_TIMEOUT := 3600
DTF_COV_TARGET  := 90
DTF_COV_MAKE    := $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))
DTF_COV_REPORT   = $(PYTHON) dv/coverage/cov_report.py --out $(DTF_COV_OUT) \
                   --exclusions $(DTF_COV_DIR)/exclusions.txt --target $(DTF_COV_TARGET) \
                   --readme README.md --tool $(VERILATOR_COVERAGE) --file-list $(DTF_F) \
                   --count 'rtl/tnx_dtf*.v' --cover-file $(DTF_COV_COVER) --test-prefix dtf- \
                   $(DTF_TB_CASES)

.PHONY: coverage-dtf coverage-dtf-build coverage-dtf-runs

coverage: coverage-dtf

ifneq ($(DTF_TB_COV_VFLAGS),)
# ----------------------------------------------------------------------------
# Runs of make test
# ----------------------------------------------------------------------------
# The bench builds every case with coverage and keeps each run in
# <case>/verdict.txt, so the runs of make test are merged here, and a case
# whose run is missing or out of date is run first. As for the engine, the
# runs fail only when a build fails, and then no run is merged.
coverage-dtf:
	@rm -rf $(DTF_COV_OUT)/annotated $(DTF_COV_OUT)/merged.dat $(DTF_COV_OUT)/coverage.txt
	@$(DTF_COV_MAKE) -k -j$(JOBS) coverage-dtf-runs \
	    || { echo "coverage-dtf: a testbench build failed, no run is merged"; exit 1; }
	$(DTF_COV_REPORT) --runs $(DTF_TB_OUT)

coverage-dtf-runs: $(foreach case,$(DTF_TB_CASES),$(DTF_TB_OUT)/$(case)/verdict.txt)

else
# ----------------------------------------------------------------------------
# Own instrumented builds, one per AXI4 address width
# ----------------------------------------------------------------------------
DTF_COV_VFLAGS   = $(DTF_TB_VFLAGS) --coverage-line --coverage-user +define+TNX_COVERAGE
DTF_COV_WIDTHS   = $(sort $(foreach case,$(DTF_TB_CASES),$(call dtf_tb_addrw,$(case))))

# Builds go one at a time, because each already compiles with two jobs
coverage-dtf:
	@rm -rf $(DTF_COV_OUT)/runs $(DTF_COV_OUT)/annotated $(DTF_COV_OUT)/merged.dat $(DTF_COV_OUT)/coverage.txt
	@$(DTF_COV_MAKE) -j1 coverage-dtf-build
	-@$(DTF_COV_MAKE) -k -j2 coverage-dtf-runs
	$(DTF_COV_REPORT) --runs $(DTF_COV_OUT)/runs

coverage-dtf-build: $(foreach w,$(DTF_COV_WIDTHS),$(DTF_COV_OUT)/obj_a$(w)/Vtnx_dtf_tb_top)

coverage-dtf-runs: $(addprefix cov-run-dtf-,$(DTF_TB_CASES))

$(DTF_COV_OUT)/obj_a%/Vtnx_dtf_tb_top: $(DTF_TB_DEPENDS) $(DTF_COV_COVER) $(DTF_COV_DIR)/coverage.mk
	$(if $(DTF_TB_VFLAGS),,@echo "coverage-dtf: dv/dtf/tb/tb.mk is not included"; exit 1)
	@mkdir -p $(DTF_COV_OUT)/obj_a$*
	$(VERILATOR) $(DTF_COV_VFLAGS) -GAXI_ADDR_W=$* -Mdir $(DTF_COV_OUT)/obj_a$* \
	    -f $(DTF_TB_RTL_LIST) $(sort $(DTF_TB_CHECKERS) $(DTF_COV_COVER)) $(DTF_TB_SOURCES) \
	    > $(DTF_COV_OUT)/obj_a$*/build.log 2>&1 \
	    || { tail -40 $(DTF_COV_OUT)/obj_a$*/build.log; exit 1; }

# A run counts when the bench printed PASS and exited with 0, as for the
# engine. The trace checker is left to the test targets. A case that names
# `addrw 33` runs on the 33-bit build.
define DTF_COV_CASE_RULE
.PHONY: cov-run-dtf-$(1)
cov-run-dtf-$(1):
	@rm -rf $(DTF_COV_OUT)/runs/$(1)
	@mkdir -p $(DTF_COV_OUT)/runs/$(1)
	@status=0; \
	timeout $(DTF_COV_TIMEOUT) $(DTF_COV_OUT)/obj_a$(call dtf_tb_addrw,$(1))/Vtnx_dtf_tb_top $(DTF_TB_RUNFLAGS) \
	    +verilator+seed+$(call dtf_tb_seed,$(1)) \
	    +verilator+coverage+file+$(DTF_COV_OUT)/runs/$(1)/coverage.dat \
	    +cmd=$(DTF_TB_CASE_DIR)/$(1).cmd +out=$(DTF_COV_OUT)/runs/$(1) \
	    > $(DTF_COV_OUT)/runs/$(1)/sim.log 2>&1 || status=$$$$?; \
	verdict=$$$$(grep -E '^(PASS|FAIL)' $(DTF_COV_OUT)/runs/$(1)/sim.log | tail -1); \
	if [ $$$$status -eq 0 ] && [ "$$$$verdict" = "PASS" ]; then \
	    echo PASS > $(DTF_COV_OUT)/runs/$(1)/verdict.txt; \
	else \
	    echo "FAIL $$$${verdict:-status $$$$status}" > $(DTF_COV_OUT)/runs/$(1)/verdict.txt; \
	fi; \
	echo "coverage run dtf-$(1): $$$$(cat $(DTF_COV_OUT)/runs/$(1)/verdict.txt)"
endef

$(foreach case,$(DTF_TB_CASES),$(eval $(call DTF_COV_CASE_RULE,$(case))))
endif
