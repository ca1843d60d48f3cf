# ============================================================================
# unit.mk
# tnx_dtf_fft bench against NumPy
# ============================================================================

DTF_FFT_DIR     := $(BUILD)/dtf_fft
DTF_FFT_SEED    ?= 7
DTF_FFT_SOURCES := rtl/tnx_fifo.v rtl/tnx_ram_sp.v rtl/tnx_dtf_twiddle_rom.v \
                   rtl/tnx_dtf_buffer.v rtl/tnx_dtf_twiddle.v rtl/tnx_dtf_cmul.v rtl/tnx_dtf_twiddle_mul.v \
                   rtl/tnx_dtf_product_mul.v rtl/tnx_dtf_bfly.v \
                   rtl/tnx_dtf_seq.v rtl/tnx_dtf_fft.v dv/checkers/tnx_fifo_checker.sv \
                   dv/dtf/checkers/tnx_dtf_fft_checker.sv \
                   dv/unit/dtf_fft/tb_dtf_fft.sv
DTF_FFT_BIN     := $(DTF_FFT_DIR)/obj/tb_dtf_fft
DTF_FFT_STAMP   := $(DTF_FFT_DIR)/build.status

# random:   random samples and chirps at every L from 64 to 4,096
# tones:    impulses, tones on and between bins, two tones 54 dB apart,
#           fractions of an LSB beside two cancelling samples
# growth:   corner values with the largest growth at every forward and
#           inverse stage, each stage input just below and above a block
#           shift limit
# extremes: largest and smallest inputs, zero samples, the limits of N and M
# stall:    bubbles on both input streams, backpressure on the bins
# abort:    an abort or error in every pass, each followed at once by a job
# rate:     N = 1,601, M = 2,048 without stalls, against the cycle budget
# concentrated: kernels with b = -1/2, 1/4, 0 and 2^-32, whose transforms
#           hold a few large bins, with N = 2, N = 21 and an impulse
DTF_FFT_CASES   := random tones growth extremes stall abort rate concentrated

UNIT_TESTS += $(addprefix test-dtf-fft-,$(DTF_FFT_CASES))

.PHONY: $(addprefix test-dtf-fft-,$(DTF_FFT_CASES)) dtf-fft-build-force

# One build serves every case. The status file says whether it succeeded,
# so that a failed build turns each case into a FAIL report.
$(DTF_FFT_STAMP): dtf-fft-build-force
	@mkdir -p $(DTF_FFT_DIR)
	@if $(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --x-initial unique --timescale 1ns/1ps \
	    +incdir+rtl $(DTF_FFT_SOURCES) --top-module tb_dtf_fft --Mdir $(DTF_FFT_DIR)/obj -o tb_dtf_fft \
	    > $(DTF_FFT_DIR)/build.log 2>&1; then echo ok > $@; else echo failed > $@; fi

dtf-fft-build-force:

# A step that fails leaves FAIL and the step name in the result file, unless
# the check has already written its own FAIL report.
define DTF_FFT_CASE
test-dtf-fft-$(1): $(DTF_FFT_STAMP)
	@mkdir -p $(DTF_FFT_DIR) $(BUILD)/results
	@rm -f $(BUILD)/results/dtf-fft-$(1).txt
	@step=build; grep -qx ok $(DTF_FFT_STAMP) \
	&& step=generate && $(PYTHON) dv/unit/dtf_fft/fft_model.py gen --case $(1) --seed $(DTF_FFT_SEED) \
	    --out $(DTF_FFT_DIR)/$(1)_stim.txt \
	&& step=simulate && timeout 600 $(DTF_FFT_BIN) +verilator+seed+$(DTF_FFT_SEED) +verilator+rand+reset+2 \
	    +stim=$(DTF_FFT_DIR)/$(1)_stim.txt +out=$(DTF_FFT_DIR)/$(1)_out.txt > $(DTF_FFT_DIR)/$(1)_sim.log 2>&1 \
	&& step=simulate && grep -q '^TEST DONE' $(DTF_FFT_DIR)/$(1)_sim.log \
	&& ! grep -q -e '%Error' -e 'Assertion failed' $(DTF_FFT_DIR)/$(1)_sim.log \
	&& step=check && $(PYTHON) dv/unit/dtf_fft/fft_model.py check --stim $(DTF_FFT_DIR)/$(1)_stim.txt \
	    --out $(DTF_FFT_DIR)/$(1)_out.txt --result $(BUILD)/results/dtf-fft-$(1).txt; \
	rc=$$$$?; \
	if [ $$$$rc -ne 0 ]; then \
	    if ! head -n 1 $(BUILD)/results/dtf-fft-$(1).txt 2>/dev/null | grep -qx FAIL; then \
	        { echo FAIL; echo "step $$$$step failed, log in $(DTF_FFT_DIR)"; \
	          grep -m5 -e '^ERROR' -e '%Error' -e 'Assertion' $(DTF_FFT_DIR)/$(1)_sim.log 2>/dev/null; } \
	            > $(BUILD)/results/dtf-fft-$(1).txt; \
	    fi; \
	    echo "test-dtf-fft-$(1): FAIL ($$$$step)"; exit 1; \
	fi; \
	echo "test-dtf-fft-$(1): PASS"
endef

$(foreach case,$(DTF_FFT_CASES),$(eval $(call DTF_FFT_CASE,$(case))))
