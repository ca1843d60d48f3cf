# ============================================================================
# soak.mk
# Random soak of the instance, outside CI
# ============================================================================

SOAK_SEEDS   ?= 1
SOAK_SCALE   ?= 1
SOAK_DIR     := $(BUILD)/soak
SOAK_CASES   := $(SOAK_DIR)/cases
SOAK_RESULTS := $(SOAK_DIR)/results
SOAK_NAMES    = $(addprefix soak_seed,$(SOAK_SEEDS))

# ----------------------------------------------------------------------------
# Generate, run through the case rule of tb.mk, then one line per seed
# ----------------------------------------------------------------------------
# The cases are run by a second make in which the case folder points at the
# generated files, so the build, run and verdict are those of test-<case>.
# The builds are made one at a time first, because each compiles with two
# jobs. A seed without a result file counts as a failure.
.PHONY: soak
soak:
	@rm -rf $(SOAK_CASES) $(SOAK_RESULTS) $(SOAK_DIR)/generate_*
	@mkdir -p $(SOAK_CASES) $(SOAK_RESULTS)
	@for seed in $(SOAK_SEEDS); do \
	    $(PYTHON) dv/tests/soak.py --scale $(SOAK_SCALE) $$seed $(SOAK_CASES)/soak_seed$$seed.cmd \
	        > $(SOAK_DIR)/generate_$$seed.log 2>&1 \
	        || echo "generator failed, see $(SOAK_DIR)/generate_$$seed.log" > $(SOAK_DIR)/generate_$$seed.err; \
	done
	@cases=$$(cd $(SOAK_CASES) && ls *.cmd 2>/dev/null | sed 's/\.cmd$$//'); \
	builds=$$(for name in $$cases; do \
	    grep -Eqs '^[[:space:]]*ninst[[:space:]]+4\b' $(SOAK_CASES)/$$name.cmd \
	    && echo $(TB_OUT)/obj_n4/Vtnx_tb_top || echo $(TB_OUT)/obj_n1/Vtnx_tb_top; done | sort -u); \
	if [ -n "$$cases" ]; then \
	    $(MAKE) --no-print-directory -j1 $$builds > $(SOAK_DIR)/build.log 2>&1 \
	        || echo "soak: build failed, see $(SOAK_DIR)/build.log"; \
	    $(MAKE) --no-print-directory -k -j$(JOBS) TB_CASE_DIR=$(SOAK_CASES) TB_RESULTS=$(SOAK_RESULTS) \
	        $$(for name in $$cases; do echo test-$$name; done) > $(SOAK_DIR)/run.log 2>&1 || true; \
	fi
	@passed=0; failed=0; \
	for seed in $(SOAK_SEEDS); do \
	    name=soak_seed$$seed; result=$(SOAK_RESULTS)/$$name.txt; \
	    ninst=$$(sed -nE 's/^ninst ([0-9]+).*/\1/p' $(SOAK_CASES)/$$name.cmd 2>/dev/null); \
	    cycles=$$(sed -nE 's/^cycles ([0-9]+).*/\1/p' $$result 2>/dev/null | head -1); \
	    counts=$$(sed -nE 's/^records ([0-9]+) aborted ([0-9]+) .* demodulated ([0-9]+)$$/\1 \2 \3/p' \
	        $(TB_OUT)/$$name/check.log 2>/dev/null | head -1); \
	    set -- $${counts:-- - -}; \
	    if [ -f $(SOAK_DIR)/generate_$$seed.err ]; then \
	        verdict=FAIL; detail="$$(cat $(SOAK_DIR)/generate_$$seed.err)"; \
	    elif [ ! -f $$result ]; then \
	        verdict=FAIL; detail="no verdict, see $(SOAK_DIR)/run.log"; \
	    else \
	        verdict=$$(head -1 $$result); detail=$$(sed -n 2p $$result); \
	        [ "$$verdict" = PASS ] && detail=""; \
	        [ "$$verdict" = PASS ] || verdict=FAIL; \
	    fi; \
	    if [ $$verdict = PASS ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	    printf '%-4s seed %-6s %s instance(s) %9s cycles %5s records %4s aborted %5s demodulated  %s\n' \
	        $$verdict $$seed "$${ninst:-1}" "$${cycles:--}" "$$1" "$$2" "$$3" "$$detail"; \
	done; \
	echo "soak: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
