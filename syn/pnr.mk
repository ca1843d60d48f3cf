# ============================================================================
# pnr.mk
# Unit layouts with the OpenROAD flow (outside CI)
# ============================================================================

PNR_UNITS     := sched dma db dds ctx demod vec_cmac vec
PNR_DTF_UNITS := dtf_fetch dtf_regs dtf_wr dtf_post dtf_kernel dtf_window_log dtf_prep \
                 dtf_twiddle_mul dtf_product_mul dtf_fft
PNR_ALL_UNITS := $(PNR_UNITS) $(PNR_DTF_UNITS)
PNR_WORK      := $(abspath $(BUILD)/pnr)

# The flow's own makefile makes some results as side effects of other steps
# and fails under parallel make, so a unit's flow runs serially and stops at
# its first failure, whatever -j and -k the layout targets run with
PNR_FLOW   = $(MAKE) -j1 -S -C $(PNR_WORK)/$(1) -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(abspath syn/config.mk) UNIT=$(1) WORK_HOME=$(PNR_WORK)/$(1)

.PHONY: pnr pnr-dtf pnr-report pnr-dtf-report $(addprefix pnr-,$(PNR_ALL_UNITS)) \
        $(addprefix pnr-synth-,$(PNR_ALL_UNITS))

# Full flow, then the summary of every unit
# make pnr lays out the engine and the distance-to-fault engine, and
# make pnr-dtf the distance-to-fault engine alone.
# A detailed route held 14 to 19 GB in the dB and vector units and in the
# distance-to-fault prep stage and transform, two of which do not fit in
# 24 GB together, and at most 11 GB in each other unit whose peak was
# measured. The other units therefore run two at a time, each on half the
# cores, and those four then run one at a time on all of them. A unit whose flow fails still lets
# the others run, and then fails the target.
PNR_LARGE     := db vec dtf_prep dtf_fft
PNR_CORES     ?= $(shell echo $$(( ($$(nproc) + 1) / 2 )))
PNR_ALL_CORES ?= $(shell nproc)

PNR_RUN    = status=0; \
             NUM_CORES=$(PNR_CORES) $(MAKE) --no-print-directory -k -j2 \
                 $(addprefix pnr-,$(filter-out $(PNR_LARGE),$(1))) || status=1; \
             NUM_CORES=$(PNR_ALL_CORES) $(MAKE) --no-print-directory -k -j1 \
                 $(addprefix pnr-,$(filter $(PNR_LARGE),$(1))) || status=1; \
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
# A parent's stamp also holds the abstract views and GDS of its blocks, so
# its layout fails the report once a block is laid out again or fails.
PNR_VIEWS  = $(addprefix $(PNR_WORK)/$(1)/results/asap7/tnx_$(1)/base/, \
             tnx_$(1).lef tnx_$(1)_WC.lib tnx_$(1)_BC.lib 6_final.gds)
PNR_QUERY  = $(MAKE) --no-print-directory -s -f syn/config.mk UNIT=$(1) \
             --eval 'print-%: ; @echo $$($$*)' print-VERILOG_FILES
PNR_STAMP  = sources="$$($(call PNR_QUERY,$(1)))" && \
             headers="$$(sed -n 's/^ *`include "\(.*\)".*/rtl\/\1/p' $$sources | sort -u)" && \
             files="$$sources $$headers $(wildcard rtl/tnx_$(1).f) \
             $(abspath syn/constraint.sdc syn/pnr_block.tcl syn/pnr_corners.tcl $(PNR_TCL_$(1))) \
             $(foreach block,$(PNR_BLOCK_$(1)),$(PNR_WORK)/$(block)/source.txt $(call PNR_VIEWS,$(block)))" && \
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
# A unit laid out around blocks places them from their finished layouts and
# abstract views, so those come first. Asked alone, such a unit takes the
# blocks' layouts if they were made from the current sources.
PNR_BLOCK_vec           := vec_cmac
PNR_BLOCK_dtf_prep      := dtf_kernel dtf_window_log
PNR_BLOCK_dtf_fft       := dtf_twiddle_mul dtf_product_mul
PNR_PARENTS             := vec dtf_prep dtf_fft
PNR_TCL_vec             := syn/pnr_pdn_vec.tcl
PNR_TCL_dtf_prep        := syn/pnr_pdn_blocks.tcl
PNR_TCL_dtf_fft         := syn/pnr_pdn_blocks.tcl

$(foreach parent,$(PNR_PARENTS),$(foreach block,$(PNR_BLOCK_$(parent)), \
    $(eval PNR_AFTER_$(block) := generate_abstract) \
    $(if $(filter pnr-$(block),$(MAKECMDGOALS)),$(eval pnr-$(parent): pnr-$(block)))))

$(addprefix pnr-,$(PNR_ALL_UNITS)): pnr-%:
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
