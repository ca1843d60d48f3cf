# ============================================================================
# mutants.mk
# Mutation runs of units whose tests pass
# ============================================================================

BUILD ?= build

# ----------------------------------------------------------------------------
# Rows
# ----------------------------------------------------------------------------
# A unit joins this list in the landing where its own tests first pass.
# MUTANT_ROWS, when set, narrows the run to the rows it names.
MUTANT_UNITS ?= ctx sched dds demod vec db dma dtf
MUTANT_ROWS  ?=
MUTANT_JOBS  ?= 2
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_WORK  := $(BUILD)/mutants
MUTANT_PICK  := awk -F'\t' '!/^\#/ && $$1 != "id" && index(" $(MUTANT_UNITS) ", " " $$2 " ") \
                && ("$(strip $(MUTANT_ROWS))" == "" || index(" $(MUTANT_ROWS) ", " " $$1 " "))
MUTANT_IDS   := $(shell $(MUTANT_PICK) { print $$1 }' $(MUTANT_TABLE))
MUTANT_TESTS := $(sort $(shell $(MUTANT_PICK) { print $$9 }' $(MUTANT_TABLE)))

# Rows whose test is a top-level case rebuild the whole testbench, so they
# start first.
MUTANT_CASES := $(addprefix test-,$(basename $(notdir $(wildcard dv/tests/cases/*.cmd)))) \
                $(addprefix test-dtf-,$(basename $(notdir $(wildcard dv/tests/cases/dtf/*.cmd))))
MUTANT_PAIRS := $(shell $(MUTANT_PICK) { print $$1 ":" $$9 }' $(MUTANT_TABLE))
MUTANT_SLOW  := $(foreach pair,$(MUTANT_PAIRS),\
                $(if $(filter $(MUTANT_CASES),$(lastword $(subst :, ,$(pair)))),$(firstword $(subst :, ,$(pair)))))
MUTANT_ORDER := $(MUTANT_SLOW) $(filter-out $(MUTANT_SLOW),$(MUTANT_IDS))

.PHONY: mutants mutants-base $(addprefix mutant-,$(MUTANT_IDS))

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
# Every mutant rebuilds a Verilator bench, which compiles with two jobs.
mutants:
	@mkdir -p $(MUTANT_WORK)
	@rm -f $(MUTANT_WORK)/base.txt $(MUTANT_IDS:%=$(MUTANT_WORK)/%/outcome)
	-@$(MAKE) --no-print-directory -f dv/mutants/mutants.mk -k -j$(MUTANT_JOBS) $(addprefix mutant-,$(MUTANT_ORDER))
	@MUTANT_WORK=$(MUTANT_WORK) dv/mutants/run.sh summary $(MUTANT_IDS)

mutants-base:
	@MUTANT_WORK=$(MUTANT_WORK) MUTANT_JOBS=$(MUTANT_JOBS) dv/mutants/run.sh base $(MUTANT_TESTS) \
	    | tee $(MUTANT_WORK)/base.txt

$(addprefix mutant-,$(MUTANT_IDS)): mutant-%: mutants-base
	@MUTANT_WORK=$(MUTANT_WORK) dv/mutants/run.sh $*
