# ============================================================================
# budget.mk
# Error budget figures of the distance-to-fault datapath
# ============================================================================

DTF_BUDGET_MODEL  := dv/dtf/model/dtf_fxp.py
DTF_BUDGET_FORMAT ?= rtl
DTF_BUDGET_OUT    := $(BUILD)/dtf_budget

# The model's format follows the buffer component width of the RTL unless
# DTF_BUDGET_FORMAT names one. The report goes to the results folder.
.PHONY: dtf-budget dtf-budget-rtl

dtf-budget:
	@mkdir -p $(BUILD)/results
	@status=0; $(PYTHON) $(DTF_BUDGET_MODEL) budget --format $(DTF_BUDGET_FORMAT) \
	    > $(BUILD)/results/dtf-budget.txt 2>&1 || status=$$?; \
	cat $(BUILD)/results/dtf-budget.txt; \
	if [ $$status -ne 0 ]; then echo "dtf-budget: FAIL"; exit 1; fi; \
	echo "dtf-budget: PASS"

# The model against the transform and prep unit benches, bit for bit
DTF_BUDGET_FFT_CASES  := tones concentrated random extremes growth
DTF_BUDGET_PREP_CASES := random:5 edge:7 window:11 chain:3

dtf-budget-rtl: $(addprefix test-dtf-fft-,$(DTF_BUDGET_FFT_CASES)) \
                $(foreach case,$(DTF_BUDGET_PREP_CASES),test-dtf-prep-$(word 1,$(subst :, ,$(case))))
	@mkdir -p $(DTF_BUDGET_OUT)
	@failed=0; \
	for case in $(DTF_BUDGET_FFT_CASES); do \
	    echo -n "fft $$case: "; \
	    $(PYTHON) $(DTF_BUDGET_MODEL) check-fft --format $(DTF_BUDGET_FORMAT) \
	        --stim $(BUILD)/dtf_fft/$${case}_stim.txt --out $(BUILD)/dtf_fft/$${case}_out.txt | tail -1 \
	        | tee $(DTF_BUDGET_OUT)/fft_$$case.txt; \
	    grep -q '^PASS' $(DTF_BUDGET_OUT)/fft_$$case.txt || failed=1; \
	done; \
	for case in $(DTF_BUDGET_PREP_CASES); do \
	    name=$${case%%:*}; seed=$${case##*:}; \
	    echo -n "prep $$name: "; \
	    $(PYTHON) $(DTF_BUDGET_MODEL) check-prep --format $(DTF_BUDGET_FORMAT) --mode $$name --seed $$seed \
	        --out $(BUILD)/dtf_prep/$${name}_out.txt | tail -1 | tee $(DTF_BUDGET_OUT)/prep_$$name.txt; \
	    grep -q '^PASS' $(DTF_BUDGET_OUT)/prep_$$name.txt || failed=1; \
	done; \
	if [ $$failed -ne 0 ]; then echo "dtf-budget-rtl: FAIL"; exit 1; fi; \
	echo "dtf-budget-rtl: PASS"
