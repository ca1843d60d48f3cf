# ============================================================================
# unit.mk
# Scheduler bench targets
# ============================================================================

SCHED_DIR      := $(BUILD)/sched
SCHED_SEED     ?= 1
SCHED_SIM_ARGS := +verilator+seed+$(SCHED_SEED) +verilator+rand+reset+2
SCHED_SOURCES  := -f rtl/tnx_sched.f dv/checkers/tnx_sched_checker.sv dv/unit/sched/tb_sched.sv

# fairness: all contexts backlogged, no conflicts, exact choice and windows
# sweep-end: sweeps end one after another, exact deficits and clamp
# deferral: dense conflicts on four instances, points passed over
# dr6: different dwells and guard settings per instance
# same-freq: two instances claim one tone in the same cycle
# lost-claim: the loser's tone freed by an abort before it selects again
# dr8a: conflicting context with a low deficit beside a long point
# dr8b: single client against a neighbour that plays continuously
# dr9: urgent claim withdrawn by an abort while a neighbour claims
# random: aborts, full rings, enable, credit backpressure, resets
# staggered: six conflicts of one instance that end at different times
# ring-drop: ring room of an urgent context taken away while claims wait
# settings: guard settings changed while heads wait and claims are up
# newcomer: heads that enter the backlog just before the synthesizer is ready
# guard-pass: guard writes while a passed-over context waits for the issue
# sblat3: the deferral case with one extra sideband stage
SCHED_CASES    := fairness sweep-end deferral dr6 same-freq lost-claim dr8a dr8b dr9 random staggered ring-drop settings guard-edge newcomer guard-pass
SCHED_ALL      := $(SCHED_CASES) sblat3

UNIT_TESTS += $(addprefix test-sched-,$(SCHED_ALL))

.PHONY: $(addprefix test-sched-,$(SCHED_ALL)) sched-build-force

# One build per sideband latency. A failed build turns each case into FAIL.
define SCHED_BUILD
$(SCHED_DIR)/build_lat$(1).status: sched-build-force
	@mkdir -p $(SCHED_DIR)
	@if $(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --x-initial unique \
	    -GSB_LAT=$(1) +incdir+rtl $(SCHED_SOURCES) --top-module tb_sched \
	    --Mdir $(SCHED_DIR)/obj_lat$(1) -o tb_sched > $(SCHED_DIR)/build_lat$(1).log 2>&1; \
	then echo ok > $$@; else echo failed > $$@; fi
endef

$(eval $(call SCHED_BUILD,2))
$(eval $(call SCHED_BUILD,3))

sched-build-force:

# The bench writes the result file. A crash, time-out or missing file is FAIL.
# $(1) target name, $(2) bench test, $(3) sideband latency
define SCHED_CASE
test-sched-$(1): $(SCHED_DIR)/build_lat$(3).status
	@mkdir -p $(BUILD)/results
	@rm -f $(BUILD)/results/sched-$(1).txt
	@res=$(BUILD)/results/sched-$(1).txt; log=$(SCHED_DIR)/$(1).log; \
	if ! grep -qx ok $(SCHED_DIR)/build_lat$(3).status; then \
	    { echo FAIL; echo "build failed, log in $(SCHED_DIR)/build_lat$(3).log"; } > $$$$res; \
	    echo "test-sched-$(1): FAIL (build)"; exit 1; \
	fi; \
	timeout 900 $(SCHED_DIR)/obj_lat$(3)/tb_sched +test=$(2) +result=$$$$res.part $(SCHED_SIM_ARGS) > $$$$log 2>&1; \
	rc=$$$$?; \
	if [ $$$$rc -eq 0 ] && [ -f $$$$res.part ] && [ "$$$$(head -n 1 $$$$res.part)" = PASS ] && \
	   ! grep -qE "Assertion failed|%Error" $$$$log; then \
	    mv $$$$res.part $$$$res; echo "test-sched-$(1): PASS"; \
	else \
	    { echo FAIL; echo "exit code $$$$rc, log in $$$$log"; \
	      if [ -f $$$$res.part ]; then tail -n +2 $$$$res.part; fi; \
	      grep -E "ERROR|Assertion failed|%Error|%Fatal" $$$$log | head -n 20; } > $$$$res; \
	    rm -f $$$$res.part; echo "test-sched-$(1): FAIL"; exit 1; \
	fi
endef

$(eval $(call SCHED_CASE,fairness,fairness,2))
$(eval $(call SCHED_CASE,sweep-end,sweep_end,2))
$(eval $(call SCHED_CASE,deferral,deferral,2))
$(eval $(call SCHED_CASE,dr6,dr6,2))
$(eval $(call SCHED_CASE,same-freq,same_freq,2))
$(eval $(call SCHED_CASE,lost-claim,lost_claim,2))
$(eval $(call SCHED_CASE,dr8a,dr8a,2))
$(eval $(call SCHED_CASE,dr8b,dr8b,2))
$(eval $(call SCHED_CASE,dr9,dr9,2))
$(eval $(call SCHED_CASE,random,random,2))
$(eval $(call SCHED_CASE,staggered,staggered,2))
$(eval $(call SCHED_CASE,ring-drop,ring_drop,2))
$(eval $(call SCHED_CASE,settings,settings,2))
$(eval $(call SCHED_CASE,guard-edge,guard_edge,2))
$(eval $(call SCHED_CASE,newcomer,newcomer,2))
$(eval $(call SCHED_CASE,guard-pass,guard_pass,2))
$(eval $(call SCHED_CASE,sblat3,deferral,3))
