# ============================================================================
# iso.mk
# Isolation shift over seeds, outside CI
# ============================================================================

ISO_SEEDS       ?= 1 2 3 4 5 6 7 8 9 10
ISO_BENCH_SEEDS ?=
ISO_QUIET       ?= 1
ISO_TRIALS      ?= 200
ISO_DIR         := $(BUILD)/iso
ISO_CASES       := $(ISO_DIR)/cases
ISO_RESULTS     := $(ISO_DIR)/results
ISO_OPTIONS      = --cases $(TB_CASE_DIR) --out $(ISO_CASES) --seeds "$(ISO_SEEDS)" \
                   --bench-seeds "$(ISO_BENCH_SEEDS)" $(if $(filter 1,$(ISO_QUIET)),--quiet) \
                   --trials $(ISO_TRIALS)

# ----------------------------------------------------------------------------
# Generate, run through the case rule of tb.mk, then the table
# ----------------------------------------------------------------------------
# As in the soak, a second make runs the variants with the case folder
# pointed at them. The pairs are compared afterwards, so the base and
# neighbour runs need no order.
.PHONY: iso-study iso-report
iso-study:
	@rm -rf $(ISO_CASES) $(ISO_RESULTS)
	@mkdir -p $(ISO_CASES) $(ISO_RESULTS)
	@$(PYTHON) dv/model/iso_study.py generate $(ISO_OPTIONS)
	@$(MAKE) --no-print-directory -j1 $(TB_OUT)/obj_n4/Vtnx_tb_top > $(ISO_DIR)/build.log 2>&1 \
	    || echo "iso-study: build failed, see $(ISO_DIR)/build.log"
	@cases=$$(cat $(ISO_CASES)/order.txt); \
	$(MAKE) --no-print-directory -k -j$(JOBS) TB_CASE_DIR=$(ISO_CASES) TB_RESULTS=$(ISO_RESULTS) \
	    $$(for name in $$cases; do echo test-$$name; done) > $(ISO_DIR)/run.log 2>&1 || true
	@$(MAKE) --no-print-directory iso-report

# Table from the runs already in the build folder
iso-report:
	@$(PYTHON) dv/model/iso_study.py report $(ISO_OPTIONS) --runs $(TB_OUT) --results $(ISO_RESULTS) --jobs $(JOBS) \
	    | tee $(ISO_DIR)/table.txt; exit $${PIPESTATUS[0]}
