# ============================================================================
# unit.mk
# tnx_vec bench, chained into tnx_db, against NumPy
# ============================================================================

VEC_DIR      := $(BUILD)/cal
VEC_SEED     ?= 1
VEC_SIM_ARGS := +verilator+seed+$(VEC_SEED) +verilator+rand+reset+2
VEC_SOURCES  := rtl/tnx_fifo.v rtl/tnx_ram_sp.v -f rtl/tnx_vec.f -f rtl/tnx_db.f \
               dv/checkers/tnx_vec_checker.sv dv/checkers/tnx_db_checker.sv dv/unit/vec/tb_vec.sv
VEC_BIN      := $(VEC_DIR)/vec_obj/tb_vec
VEC_STAMP    := $(VEC_DIR)/vec_build.status

# vec: every uncorrected case, checked exactly
# vec-cal: correction on a 1,024-point grid, clamping, throughput, and
# neighbouring terms of unlike exponents, zero terms and short tables
# vec-load: loads with backpressure, read errors and points running beside
VEC_CASES    := vec vec-cal vec-load

UNIT_TESTS += $(addprefix test-,$(VEC_CASES))

.PHONY: $(addprefix test-,$(VEC_CASES)) vec-build-force

# One build serves every case. The status file says whether it succeeded,
# so that a failed build turns each case into a FAIL report.
$(VEC_STAMP): vec-build-force
	@mkdir -p $(VEC_DIR)
	@if $(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --x-initial unique \
	    +incdir+rtl $(VEC_SOURCES) --top-module tb_vec --Mdir $(VEC_DIR)/vec_obj -o tb_vec \
	    > $(VEC_DIR)/vec_build.log 2>&1; then echo ok > $@; else echo failed > $@; fi

vec-build-force:

# A step that fails leaves FAIL and the step name in the result file, unless
# the reference check has already written its own FAIL report.
define VEC_CASE
test-$(1): $(VEC_STAMP)
	@mkdir -p $(VEC_DIR) $(BUILD)/results
	@rm -f $(BUILD)/results/$(1).txt
	@step=build; grep -qx ok $(VEC_STAMP) \
	&& step=generate && $(PYTHON) dv/unit/vec/vec_model.py gen --scenario $(2) --seed $(VEC_SEED) \
	    --out $(VEC_DIR)/$(1)_stim.txt --mem $(VEC_DIR)/$(1)_mem.hex \
	&& step=simulate && timeout 900 $(VEC_BIN) $(VEC_SIM_ARGS) $(3) \
	    +stim=$(VEC_DIR)/$(1)_stim.txt +mem=$(VEC_DIR)/$(1)_mem.hex +out=$(VEC_DIR)/$(1)_out.txt \
	    > $(VEC_DIR)/$(1)_sim.log 2>&1 \
	&& step=check && $(PYTHON) dv/unit/vec/vec_model.py check --scenario $(2) --stim $(VEC_DIR)/$(1)_stim.txt \
	    --mem $(VEC_DIR)/$(1)_mem.hex --out $(VEC_DIR)/$(1)_out.txt --result $(BUILD)/results/$(1).txt; \
	rc=$$$$?; \
	if [ $$$$rc -ne 0 ]; then \
	    if ! head -n 1 $(BUILD)/results/$(1).txt 2>/dev/null | grep -qx FAIL; then \
	        { echo FAIL; echo "step $$$$step failed, log in $(VEC_DIR)"; } > $(BUILD)/results/$(1).txt; \
	    fi; \
	    echo "test-$(1): FAIL ($$$$step)"; exit 1; \
	fi; \
	echo "test-$(1): PASS"
endef

$(eval $(call VEC_CASE,vec,vec,))
$(eval $(call VEC_CASE,vec-cal,cal,+gap=30 +request=25))
$(eval $(call VEC_CASE,vec-load,load,+gap=45 +request=10))
