# ============================================================================
# unit.mk
# tnx_vec bench, chained into tnx_db, against NumPy
# ============================================================================

VECDB_DIR    ?= $(BUILD)/vecdb
VEC_SEED     ?= 1
VEC_SIM_ARGS := +verilator+seed+$(VEC_SEED) +verilator+rand+reset+2
VEC_SOURCES  := rtl/tnx_fifo.v rtl/tnx_ram_sp.v -f rtl/tnx_vec.f -f rtl/tnx_db.f \
               dv/checkers/tnx_vec_checker.sv dv/checkers/tnx_db_checker.sv dv/unit/vec/tb_vec.sv
VEC_RESULT   := $(BUILD)/results/vec.txt

UNIT_TESTS += test-vec

.PHONY: test-vec

# A step that fails leaves FAIL and the step name in the result file, unless
# the reference check has already written its own FAIL report.
test-vec:
	@mkdir -p $(VECDB_DIR) $(BUILD)/results
	@rm -f $(VEC_RESULT)
	@step=generate; \
	$(PYTHON) dv/unit/vec/vec_model.py gen --seed $(VEC_SEED) --out $(VECDB_DIR)/vec_stim.txt \
	&& step=build && $(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --x-initial unique \
	    +incdir+rtl $(VEC_SOURCES) --top-module tb_vec --Mdir $(VECDB_DIR)/vec_obj -o tb_vec \
	    > $(VECDB_DIR)/vec_build.log 2>&1 \
	&& step=simulate && timeout 900 $(VECDB_DIR)/vec_obj/tb_vec $(VEC_SIM_ARGS) \
	    +stim=$(VECDB_DIR)/vec_stim.txt +out=$(VECDB_DIR)/vec_out.txt > $(VECDB_DIR)/vec_sim.log 2>&1 \
	&& step=check && $(PYTHON) dv/unit/vec/vec_model.py check --stim $(VECDB_DIR)/vec_stim.txt \
	    --out $(VECDB_DIR)/vec_out.txt --result $(VEC_RESULT); \
	rc=$$?; \
	if [ $$rc -ne 0 ]; then \
	    if ! head -n 1 $(VEC_RESULT) 2>/dev/null | grep -qx FAIL; then \
	        { echo FAIL; echo "step $$step failed, log in $(VECDB_DIR)"; } > $(VEC_RESULT); \
	    fi; \
	    echo "test-vec: FAIL ($$step)"; exit 1; \
	fi; \
	echo "test-vec: PASS"
