# ============================================================================
# unit.mk
# Context unit bench targets
# ============================================================================

CTX_DIR      := $(BUILD)/ctx
CTX_SEED     ?= 7
CTX_SIM_ARGS := +verilator+seed+$(CTX_SEED) +verilator+rand+reset+2
CTX_SOURCES  := rtl/tnx_ram_sp.v -f rtl/tnx_ctx.f dv/checkers/tnx_ctx_checker.sv \
                dv/checkers/tnx_ctx_queue_checker.sv dv/unit/ctx/tb_ctx.sv
CTX_BIN      := $(CTX_DIR)/obj/tb_ctx
CTX_STAMP    := $(CTX_DIR)/build.status

# regs: reset values, refusals, rings, staging and settings against takes
# checks: every descriptor check in its order, queue full
# linear: random linear sweeps on all contexts against exact points
# list: list sweeps, bad entries and read errors at the head point
# abort: aborts of running, preparing and list sweeps beside others
# cal: load refusals, reciprocal for every step length, binding at sweep start
# limit: line loads, loading and used lines
# counters: event counters, clears, interrupts, record write error
# reset: reset in mid-traffic, in each cycle of a read and a write, and an access in the first cycle after
# ramp: RAMP writes against the settle of queued and running sweeps
# guard: guard settings write flag against accepted, refused and other writes
# race: counter and interrupt clears, reads and a calibration swap against events in one cycle
# sweepstart: queued sweeps start at the end of the previous one, bound to the bank active then
# bounds: idle starts and first points against their bounds under random load
# grant: late and prepared first points against other requests the pointer favours
CTX_CASES    := regs checks linear list abort cal limit counters reset ramp guard race sweepstart bounds \
                grant

UNIT_TESTS += $(addprefix test-ctx-,$(CTX_CASES))

.PHONY: $(addprefix test-ctx-,$(CTX_CASES)) ctx-build-force

# One build serves every case, and a failed build turns each case into FAIL.
# The bench's test program is one coroutine that takes minutes to compile
# with optimization, while every case runs in about a second, so the model
# is compiled without it.
$(CTX_STAMP): ctx-build-force
	@mkdir -p $(CTX_DIR)
	@if $(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --x-initial unique \
	    -MAKEFLAGS "OPT_FAST=-O0" \
	    --timescale 1ns/1ps +incdir+rtl +incdir+dv/unit/ctx $(CTX_SOURCES) --top-module tb_ctx \
	    --Mdir $(CTX_DIR)/obj -o tb_ctx > $(CTX_DIR)/build.log 2>&1; \
	then echo ok > $@; else echo failed > $@; fi

ctx-build-force:

# A case passes only with its PASS line and no assertion or runtime error
define CTX_CASE
test-ctx-$(1): $(CTX_STAMP)
	@mkdir -p $(BUILD)/results
	@rm -f $(BUILD)/results/ctx-$(1).txt
	@log=$(CTX_DIR)/$(1).log; res=$(BUILD)/results/ctx-$(1).txt; \
	if ! grep -qx ok $(CTX_STAMP); then \
	    { echo FAIL; echo "build failed, log in $(CTX_DIR)/build.log"; } > $$$$res; \
	    echo "test-ctx-$(1): FAIL (build)"; exit 1; \
	fi; \
	timeout 900 $(CTX_BIN) +TEST=$(1) $(CTX_SIM_ARGS) > $$$$log 2>&1; \
	if grep -qx "TEST PASS $(1)" $$$$log && ! grep -qE "Assertion failed|%Error|ERROR" $$$$log; then \
	    { echo PASS; grep -E "^(checks|linear|list|guard|race|sweepstart|prepared|unprepared|bounds|grant) " $$$$log; } > $$$$res; \
	    echo "test-ctx-$(1): PASS"; \
	else \
	    { echo FAIL; grep -E "ERROR|Assertion|%Error|^checks" $$$$log | head -n 40; \
	      echo "log in $$$$log"; } > $$$$res; \
	    echo "test-ctx-$(1): FAIL"; exit 1; \
	fi
endef

$(foreach c,$(CTX_CASES),$(eval $(call CTX_CASE,$(c))))
