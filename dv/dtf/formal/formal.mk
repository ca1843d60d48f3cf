# ============================================================================
# formal.mk
# Distance-to-fault proofs and their summary
# ============================================================================

# The engine's formal.mk, included before this file, gives SBY, FORMAL_DIR
# and FORMAL_TIMEOUT. The proofs join its FORMAL_PROOFS, so its summary in
# results/formal.txt counts them too.
SBY            ?= sby
FORMAL_DIR     ?= $(BUILD)/formal
FORMAL_TIMEOUT ?= 600

# ----------------------------------------------------------------------------
# Proofs: name, sby file, task, scope of the result
# ----------------------------------------------------------------------------
DTF_FORMAL := dv/dtf/formal

DTF_PROOFS := dtf-fft-roles dtf-fft-progress dtf-fft-reach dtf-regs-reach dtf-regs-queue

FORMAL_dtf-regs-queue   := $(DTF_FORMAL)/queue.sby prove    unbounded (k-induction, depth 4), full size, register port and job end free
FORMAL_dtf-regs-reach   := $(DTF_FORMAL)/queue.sby reach    cover, waiting job, discard, promotion and followed job reached within 100 cycles
FORMAL_dtf-fft-roles    := $(DTF_FORMAL)/fft.sby   roles    unbounded (k-induction, depth 20), L 64 to 4,096, streams and read and write sides free
FORMAL_dtf-fft-progress := $(DTF_FORMAL)/fft.sby   progress unbounded (k-induction, depth 20), L 64 to 4,096, stage within L/2 + 32 own cycles
FORMAL_dtf-fft-reach    := $(DTF_FORMAL)/fft.sby   reach    cover, second kernel stage, sample load and aborted end reached within 80 cycles, L 64 and 128

FORMAL_PROOFS += $(DTF_PROOFS)

.PHONY: formal-dtf formal-dtf-run $(addprefix formal-,$(DTF_PROOFS))

# A proof passes only when sby leaves its PASS marker. A failure, an error,
# an undecided engine or a time-out leaves none, counts as FAIL and fails
# the target.
define DTF_FORMAL_PROOF
formal-$(1):
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/$(1) $(FORMAL_DIR)/$(1).txt
	@TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_DIR)/$(1) \
	    $(word 1,$(FORMAL_$(1))) $(word 2,$(FORMAL_$(1))) > $(FORMAL_DIR)/$(1).log 2>&1; \
	if [ -f $(FORMAL_DIR)/$(1)/PASS ]; then \
	    echo "PASS $(1): $(wordlist 3,99,$(FORMAL_$(1)))"; \
	else \
	    echo "FAIL $(1): $(wordlist 3,99,$(FORMAL_$(1))), log in $(FORMAL_DIR)/$(1).log"; \
	fi > $(FORMAL_DIR)/$(1).txt; \
	cat $(FORMAL_DIR)/$(1).txt; \
	[ -f $(FORMAL_DIR)/$(1)/PASS ]
endef

$(foreach p,$(DTF_PROOFS),$(eval $(call DTF_FORMAL_PROOF,$(p))))

# ----------------------------------------------------------------------------
# Runs and summary
# ----------------------------------------------------------------------------
# make formal runs these proofs among the engine's and counts them in its
# summary. formal-dtf-run runs them alone for the block's own summary.
formal-dtf-run:
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix formal-,$(DTF_PROOFS))

formal-dtf: formal-dtf-run
	@mkdir -p $(BUILD)/results
	@res=$(BUILD)/results/formal-dtf.txt; pass=0; total=0; detail=""; \
	for p in $(DTF_PROOFS); do \
	    total=$$((total + 1)); \
	    line=$$(head -n 1 $(FORMAL_DIR)/$$p.txt 2>/dev/null); \
	    [ -n "$$line" ] || line="FAIL $$p: no result"; \
	    case "$$line" in PASS*) pass=$$((pass + 1));; esac; \
	    detail="$$detail$$line"$$'\n'; \
	done; \
	if [ $$pass -eq $$total ]; then verdict=PASS; else verdict=FAIL; fi; \
	{ echo $$verdict; printf "%s" "$$detail"; } > $$res; \
	echo "formal-dtf: $$verdict, $$pass of $$total proofs, scope and depth of each in $$res"; \
	[ $$verdict = PASS ]
