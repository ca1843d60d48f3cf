# ============================================================================
# unit.mk
# tnx_db bench: CORDIC, log, limits and margins against NumPy
# ============================================================================

VECDB_DIR   ?= $(BUILD)/vecdb
DB_SEED     ?= 1
DB_SIM_ARGS := +verilator+seed+$(DB_SEED) +verilator+rand+reset+2
DB_SOURCES  := rtl/tnx_fifo.v rtl/tnx_ram_sp.v -f rtl/tnx_db.f \
               dv/checkers/tnx_db_checker.sv dv/unit/db/tb_db.sv
DB_RESULT   := $(BUILD)/results/db.txt

UNIT_TESTS += test-db

.PHONY: test-db

# A step that fails leaves FAIL and the step name in the result file, unless
# the reference check has already written its own FAIL report.
test-db:
	@mkdir -p $(VECDB_DIR) $(BUILD)/results
	@rm -f $(DB_RESULT)
	@step=generate; \
	$(PYTHON) dv/unit/db/db_model.py gen --seed $(DB_SEED) --out $(VECDB_DIR)/db_stim.txt \
	&& step=build && $(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --x-initial unique \
	    +incdir+rtl $(DB_SOURCES) --top-module tb_db --Mdir $(VECDB_DIR)/db_obj -o tb_db \
	    > $(VECDB_DIR)/db_build.log 2>&1 \
	&& step=simulate && timeout 900 $(VECDB_DIR)/db_obj/tb_db $(DB_SIM_ARGS) \
	    +stim=$(VECDB_DIR)/db_stim.txt +out=$(VECDB_DIR)/db_out.txt > $(VECDB_DIR)/db_sim.log 2>&1 \
	&& step=check && $(PYTHON) dv/unit/db/db_model.py check --stim $(VECDB_DIR)/db_stim.txt \
	    --out $(VECDB_DIR)/db_out.txt --result $(DB_RESULT); \
	rc=$$?; \
	if [ $$rc -ne 0 ]; then \
	    if ! head -n 1 $(DB_RESULT) 2>/dev/null | grep -qx FAIL; then \
	        { echo FAIL; echo "step $$step failed, log in $(VECDB_DIR)"; } > $(DB_RESULT); \
	    fi; \
	    echo "test-db: FAIL ($$step)"; exit 1; \
	fi; \
	echo "test-db: PASS"
