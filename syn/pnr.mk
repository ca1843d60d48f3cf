# ============================================================================
# pnr.mk
# Unit layouts with the OpenROAD flow (outside CI)
# ============================================================================

PNR_UNITS     := sched dma db dds ctx demod vec_cmac vec
PNR_DTF_UNITS := dtf_fetch dtf_regs dtf_wr dtf_post dtf_prep dtf_fft
PNR_ALL_UNITS := $(PNR_UNITS) $(PNR_DTF_UNITS)
PNR_WORK      := $(abspath $(BUILD)/pnr)
PNR_FLOW   = $(MAKE) -C $(PNR_WORK)/$(1) -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(abspath syn/config.mk) UNIT=$(1) WORK_HOME=$(PNR_WORK)/$(1)

.PHONY: pnr pnr-dtf pnr-report pnr-dtf-report $(addprefix pnr-,$(PNR_ALL_UNITS)) \
        $(addprefix pnr-synth-,$(PNR_ALL_UNITS))

# Full flow, then the summary of every unit
# make pnr lays out the engine and the distance-to-fault engine, and
# make pnr-dtf the distance-to-fault engine alone.
# A detailed route holds 8 to 12 GB whatever its thread count, so two
# units run at a time, each on half the cores. A unit whose flow fails still
# lets the others run, and then fails the target.
PNR_CORES ?= $(shell echo $$(( ($$(nproc) + 1) / 2 )))

PNR_RUN    = status=0; \
             NUM_CORES=$(PNR_CORES) $(MAKE) --no-print-directory -k -j2 $(addprefix pnr-,$(1)) || status=1; \
             $(PYTHON) syn/pnr_report.py --work $(PNR_WORK) $(1) || status=1; \
             exit $$status

pnr:
	@$(call PNR_RUN,$(PNR_ALL_UNITS))

pnr-dtf:
	@$(call PNR_RUN,$(PNR_DTF_UNITS))

pnr-report:
	$(PYTHON) syn/pnr_report.py --work $(PNR_WORK) $(PNR_ALL_UNITS)

pnr-dtf-report:
	$(PYTHON) syn/pnr_report.py --work $(PNR_WORK) $(PNR_DTF_UNITS)

# Sources of a unit's layout
# The stamp names the commit and holds a checksum of the unit's flow
# variables from syn/config.mk and of every file the layout reads, so the
# report can refuse a layout whose sources have changed since.
PNR_QUERY  = $(MAKE) --no-print-directory -s -f syn/config.mk UNIT=$(1) \
             --eval 'print-%: ; @echo $$($$*)' print-VERILOG_FILES
PNR_STAMP  = sources="$$($(call PNR_QUERY,$(1)))" && \
             headers="$$(sed -n 's/^ *`include "\(.*\)".*/rtl\/\1/p' $$sources | sort -u)" && \
             files="$$sources $$headers $(wildcard rtl/tnx_$(1).f) \
             $(abspath syn/constraint.sdc syn/pnr_block.tcl syn/pnr_corners.tcl $(PNR_TCL_$(1))) \
             $(if $(PNR_BLOCK_$(1)),$(PNR_WORK)/$(PNR_BLOCK_$(1))/source.txt)" && \
             config="$$($(PYTHON) syn/pnr_report.py --config-digest $(1))" && \
             { echo "commit $$(git rev-parse HEAD 2>/dev/null || echo unknown)$$(git diff --quiet HEAD -- rtl syn 2>/dev/null || echo ' with local changes')"; \
               echo "config $$config"; \
               sha256sum $$files | sed "s|  $(CURDIR)/|  |"; } > $(PNR_WORK)/$(1)/source.txt

# Every run starts from an empty work folder, so no report of an earlier run
# is read, and the flow's exit status is kept beside the reports.
PNR_CLEAN  = mkdir -p $(PNR_WORK)/$(1) && \
             rm -rf $(addprefix $(PNR_WORK)/$(1)/,results logs reports objects flow.status source.txt size.txt) && \
             $(call PNR_FLOW,$(1)) --no-print-directory -s print-LAYOUT_SIZE | \
             sed -n 's/^LAYOUT_SIZE: *//p' > $(PNR_WORK)/$(1)/size.txt

# One unit to the finished layout
# The vector unit places its multiply-add as a block, so that block's
# layout and abstract views come first. Asked alone, the vector unit takes
# the block's finished layout if it was made from the current sources.
PNR_AFTER_vec_cmac := generate_abstract
PNR_BLOCK_vec      := vec_cmac
PNR_TCL_vec        := syn/pnr_pdn_vec.tcl

ifneq ($(filter pnr-vec_cmac,$(MAKECMDGOALS)),)
pnr-vec: pnr-vec_cmac
endif

# The preparation stage and the transform are above 40,000 cells and have
# no layout size yet, so their layout fails before the flow starts.
PNR_UNSIZED := dtf_prep dtf_fft
PNR_UNSIZED_MESSAGE = pnr-$*: no layout size below 40,000 cells is set in syn/config.mk

$(addprefix pnr-,$(PNR_ALL_UNITS)): pnr-%:
	@$(if $(filter $*,$(PNR_UNSIZED)),echo "$(PNR_UNSIZED_MESSAGE)"; exit 1)
	@$(if $(PNR_BLOCK_$*),$(PYTHON) syn/pnr_report.py --work $(PNR_WORK) $(PNR_BLOCK_$*) > /dev/null || \
	    { echo "pnr-$*: no passing layout of $(PNR_BLOCK_$*) from the current sources"; exit 1; })
	@$(call PNR_CLEAN,$*) && $(call PNR_STAMP,$*)
	@status=0; \
	$(call PNR_FLOW,$*) finish $(PNR_AFTER_$*) 2>&1 | tee $(PNR_WORK)/$*/flow.log; \
	status=$${PIPESTATUS[0]}; \
	echo $$status > $(PNR_WORK)/$*/flow.status; \
	exit $$status
	$(PYTHON) syn/pnr_report.py --work $(PNR_WORK) $*

# Synthesis alone at the layout size, for the cell count
$(addprefix pnr-synth-,$(PNR_ALL_UNITS)): pnr-synth-%:
	@$(call PNR_CLEAN,$*)
	$(call PNR_FLOW,$*) synth
