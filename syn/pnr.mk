# ============================================================================
# pnr.mk
# Unit layouts with the OpenROAD flow (outside CI)
# ============================================================================

PNR_UNITS := sched dma db dds ctx demod vec_cmac vec
PNR_WORK  := $(abspath $(BUILD)/pnr)
PNR_FLOW   = $(MAKE) -C $(PNR_WORK)/$(1) -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(abspath syn/config.mk) UNIT=$(1) WORK_HOME=$(PNR_WORK)/$(1)

.PHONY: pnr pnr-report $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-synth-,$(PNR_UNITS))

# Full flow, then the summary of every unit
# A detailed route holds 8 to 12 GB whatever its thread count, so two
# units run at a time, each on half the cores.
PNR_CORES ?= $(shell echo $$(( ($$(nproc) + 1) / 2 )))

pnr:
	-@NUM_CORES=$(PNR_CORES) $(MAKE) --no-print-directory -k -j2 $(addprefix pnr-,$(PNR_UNITS))
	$(PYTHON) syn/pnr_report.py --work $(PNR_WORK) $(PNR_UNITS)

pnr-report:
	$(PYTHON) syn/pnr_report.py --work $(PNR_WORK) $(PNR_UNITS)

# Layout size check
# The flow does not see a parameter change, so a work folder built at another
# or an unknown size is removed first.
PNR_SIZE = mkdir -p $(PNR_WORK)/$(1) && \
           $(call PNR_FLOW,$(1)) --no-print-directory -s print-LAYOUT_SIZE | \
           sed -n 's/^LAYOUT_SIZE: *//p' > $(PNR_WORK)/$(1)/size.new && \
           { cmp -s $(PNR_WORK)/$(1)/size.new $(PNR_WORK)/$(1)/size.txt || \
             rm -rf $(addprefix $(PNR_WORK)/$(1)/,results logs reports objects); } && \
           mv $(PNR_WORK)/$(1)/size.new $(PNR_WORK)/$(1)/size.txt

# One unit to the finished layout
# The vector unit places its multiply-add as a block, so that block's
# layout and abstract views come first.
PNR_AFTER_vec_cmac := generate_abstract

pnr-vec: pnr-vec_cmac

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@$(call PNR_SIZE,$*)
	$(call PNR_FLOW,$*) finish $(PNR_AFTER_$*) 2>&1 | tee $(PNR_WORK)/$*/flow.log; exit $${PIPESTATUS[0]}
	$(PYTHON) syn/pnr_report.py --work $(PNR_WORK) $*

# Synthesis alone at the layout size, for the cell count
$(addprefix pnr-synth-,$(PNR_UNITS)): pnr-synth-%:
	@$(call PNR_SIZE,$*)
	$(call PNR_FLOW,$*) synth
