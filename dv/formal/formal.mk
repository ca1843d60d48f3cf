# ============================================================================
# formal.mk
# SymbiYosys proofs and their summary
# ============================================================================

SBY            ?= sby
FORMAL_DIR     := $(BUILD)/formal
FORMAL_TIMEOUT ?= 600

# ----------------------------------------------------------------------------
# Proofs: name, sby file, task, scope of the result
# ----------------------------------------------------------------------------
FORMAL_SCHED := dv/formal/sched

FORMAL_PROOFS := sched-slots sched-claim-safety sched-claim-progress \
                 sched-claim-safety3 sched-claim-progress3 sched-pair \
                 sched-defer sched-defer-reach sched-issue sched-issue-reach

FORMAL_sched-slots           := $(FORMAL_SCHED)/slots.sby prove     unbounded (k-induction), 8 slots
FORMAL_sched-claim-safety    := $(FORMAL_SCHED)/claim.sby safety    unbounded (PDR), SB_LAT 2
FORMAL_sched-claim-progress  := $(FORMAL_SCHED)/claim.sby progress  unbounded (PDR), SB_LAT 2, wait below 8 cycles
FORMAL_sched-claim-safety3   := $(FORMAL_SCHED)/claim.sby safety3   unbounded (PDR), SB_LAT 3
FORMAL_sched-claim-progress3 := $(FORMAL_SCHED)/claim.sby progress3 unbounded (PDR), SB_LAT 3, wait below 9 cycles
FORMAL_sched-pair            := $(FORMAL_SCHED)/pair.sby  bmc       bounded, depth 40 cycles
FORMAL_sched-defer           := $(FORMAL_SCHED)/defer.sby prove     unbounded (PDR), 2 contexts, inputs free
FORMAL_sched-defer-reach     := $(FORMAL_SCHED)/defer.sby reach     cover, third deferral reached within 40 cycles
FORMAL_sched-issue           := $(FORMAL_SCHED)/issue.sby prove     unbounded (PDR), full size, synthesizer ready and withdraw rules assumed
FORMAL_sched-issue-reach     := $(FORMAL_SCHED)/issue.sby reach     cover, issue taken and dropped within 40 cycles

# Proofs of the other units, one proofs.mk per folder adding to FORMAL_PROOFS
-include $(wildcard dv/formal/*/proofs.mk)

# Every proof of both blocks runs in one parallel run, the longest first so
# that none is left running alone at the end. The order follows the times of
# a two-core run. FORMAL_RUN is expanded late because a block included after
# this file adds its proofs to FORMAL_PROOFS.
FORMAL_LONG := ctx-late-reach sched-defer dtf-fft-reach dma-drain sched-pair dtf-fft-progress \
               dtf-regs-reach demod-queue ctx-prep-reach sched-issue sched-defer-reach dds-lane \
               dma-order sched-claim-safety3 sched-claim-safety
FORMAL_RUN   = $(foreach p,$(FORMAL_LONG),$(filter $(p),$(FORMAL_PROOFS))) $(filter-out $(FORMAL_LONG),$(FORMAL_PROOFS))

.PHONY: formal formal-run $(addprefix formal-,$(FORMAL_PROOFS))

# A proof passes only when sby leaves its PASS marker. A failure, an error,
# an undecided engine or a time-out leaves none and counts as FAIL.
define FORMAL_PROOF
formal-$(1):
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/$(1) $(FORMAL_DIR)/$(1).txt
	@TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_DIR)/$(1) \
	    $(word 1,$(FORMAL_$(1))) $(word 2,$(FORMAL_$(1))) > $(FORMAL_DIR)/$(1).log 2>&1; \
	if [ -f $(FORMAL_DIR)/$(1)/PASS ]; then \
	    echo "PASS $(1): $(wordlist 3,99,$(FORMAL_$(1)))"; \
	else \
	    echo "FAIL $(1): $(wordlist 3,99,$(FORMAL_$(1))), log in $(FORMAL_DIR)/$(1).log"; \
	fi > $(FORMAL_DIR)/$(1).txt
endef

$(foreach p,$(FORMAL_PROOFS),$(eval $(call FORMAL_PROOF,$(p))))

# A failed proof leaves its verdict to the summary below
formal-run:
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix formal-,$(FORMAL_RUN))

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
formal: formal-run
	@mkdir -p $(BUILD)/results
	@res=$(BUILD)/results/formal.txt; pass=0; total=0; detail=""; \
	for p in $(FORMAL_PROOFS); do \
	    total=$$((total + 1)); \
	    line=$$(head -n 1 $(FORMAL_DIR)/$$p.txt 2>/dev/null); \
	    [ -n "$$line" ] || line="FAIL $$p: no result"; \
	    case "$$line" in PASS*) pass=$$((pass + 1));; esac; \
	    detail="$$detail$$line"$$'\n'; \
	done; \
	if [ $$pass -eq $$total ]; then verdict=PASS; else verdict=FAIL; fi; \
	{ echo $$verdict; printf "%s" "$$detail"; } > $$res; \
	echo "formal: $$verdict, $$pass of $$total proofs, scope and depth of each in $$res"; \
	[ $$verdict = PASS ]
