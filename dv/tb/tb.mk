# ============================================================================
# tb.mk
# Engine testbench builds and case targets
# ============================================================================

VERILATOR ?= verilator
PYTHON    ?= python3
BUILD     ?= build

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
TB_DIR        := dv/tb
TB_CASE_DIR   := dv/tests/cases
TB_OUT        := $(BUILD)/tb
TB_RESULTS    := $(BUILD)/results
TB_RTL_LIST   ?= rtl/tnx_top.f
TB_RTL_FILES   = $(wildcard rtl/*.v rtl/*.vh rtl/*.f)
TB_CHECKERS    = $(wildcard dv/checkers/*.sv)
TB_SOURCES    := $(TB_DIR)/tnx_tb_pkg.sv \
                 $(TB_DIR)/tnx_tb_axil_master.sv \
                 $(TB_DIR)/tnx_tb_axil_monitor.sv \
                 $(TB_DIR)/tnx_tb_axi_mem.sv \
                 $(TB_DIR)/tnx_tb_axi_monitor.sv \
                 $(TB_DIR)/tnx_tb_plant.sv \
                 $(TB_DIR)/tnx_tb_top.sv
TB_DEPENDS     = $(TB_SOURCES) $(TB_DIR)/tnx_tb_commands.svh $(TB_RTL_FILES) $(TB_CHECKERS)

# Random initial state on a fixed seed; checkers and assertions always on
TB_VFLAGS     := --binary --timing --assert -Wno-fatal -j 2 \
                 --x-assign unique --x-initial unique \
                 --top-module tnx_tb_top -I$(TB_DIR) -Irtl --timescale 1ps/1ps \
                 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"
TB_RUNFLAGS   := +verilator+rand+reset+2

# ----------------------------------------------------------------------------
# Builds, one per instance count
# ----------------------------------------------------------------------------
$(TB_OUT)/obj_n%/Vtnx_tb_top: $(TB_DEPENDS)
	@mkdir -p $(TB_OUT)/obj_n$*
	$(VERILATOR) $(TB_VFLAGS) -GNINST=$* -Mdir $(TB_OUT)/obj_n$* \
	    -f $(TB_RTL_LIST) $(TB_CHECKERS) $(TB_SOURCES) \
	    > $(TB_OUT)/obj_n$*/build.log 2>&1 \
	    || { tail -40 $(TB_OUT)/obj_n$*/build.log; exit 1; }

.PHONY: tb-build
tb-build: $(TB_OUT)/obj_n1/Vtnx_tb_top $(TB_OUT)/obj_n4/Vtnx_tb_top

# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------
# A case that names `ninst 4` runs on the four-instance build. The
# simulator seed follows the case's own `seed` line.
TB_CASES      := $(sort $(basename $(notdir $(wildcard $(TB_CASE_DIR)/*.cmd))))
TOP_TESTS     += $(addprefix test-,$(TB_CASES))

tb_ninst = $(if $(shell grep -Eqs '^[[:space:]]*ninst[[:space:]]+4\b' $(TB_CASE_DIR)/$(1).cmd && echo 4),4,1)
tb_seed  = $(or $(shell sed -nE 's/^[[:space:]]*seed[[:space:]]+([0-9]+).*/\1/p' $(TB_CASE_DIR)/$(1).cmd | head -1),1)

define TB_CASE_RULE
.PHONY: test-$(1)
test-$(1): $(TB_OUT)/obj_n$(call tb_ninst,$(1))/Vtnx_tb_top
	@mkdir -p $(TB_OUT)/$(1) $(TB_RESULTS)
	@rm -f $(TB_OUT)/$(1)/*.log
	@status=0; reason=""; \
	timeout 3600 $(TB_OUT)/obj_n$(call tb_ninst,$(1))/Vtnx_tb_top $(TB_RUNFLAGS) \
	    +verilator+seed+$(call tb_seed,$(1)) \
	    +cmd=$(TB_CASE_DIR)/$(1).cmd +out=$(TB_OUT)/$(1) \
	    > $(TB_OUT)/$(1)/sim.log 2>&1 || status=$$$$?; \
	verdict=$$$$(grep -E '^(PASS|FAIL)' $(TB_OUT)/$(1)/sim.log | tail -1); \
	if [ $$$$status -ne 0 ] || [ "$$$$verdict" != "PASS" ]; then \
	    reason="$$$${verdict:-$$$$(grep -m1 -E '%Error|%Fatal|Assertion' $(TB_OUT)/$(1)/sim.log)}"; \
	    reason="$$$${reason:-simulation ended with status $$$$status}"; \
	elif [ -f dv/model/check_case.py ]; then \
	    $(PYTHON) dv/model/check_case.py $(TB_CASE_DIR)/$(1).cmd $(TB_OUT)/$(1) \
	        > $(TB_OUT)/$(1)/check.log 2>&1 || status=$$$$?; \
	    check=$$$$(tail -1 $(TB_OUT)/$(1)/check.log); \
	    if [ $$$$status -ne 0 ] || [ "$$$$check" != "PASS" ]; then \
	        reason="checker: $$$${check:-no verdict, status $$$$status}"; \
	    fi; \
	fi; \
	if [ -z "$$$$reason" ]; then \
	    { echo PASS; grep -E '^cycles ' $(TB_OUT)/$(1)/sim.log; } > $(TB_RESULTS)/$(1).txt; \
	    echo "PASS $(1)"; \
	else \
	    { echo FAIL; echo "$$$$reason"; grep -E '^cycles ' $(TB_OUT)/$(1)/sim.log; \
	      grep -m 20 -E '^ERROR' $(TB_OUT)/$(1)/sim.log; } > $(TB_RESULTS)/$(1).txt; \
	    echo "FAIL $(1): $$$$reason"; exit 1; \
	fi
endef

$(foreach case,$(TB_CASES),$(eval $(call TB_CASE_RULE,$(case))))

# ----------------------------------------------------------------------------
# Cases compared against a reference run
# ----------------------------------------------------------------------------
test-sig_ident_mix:   test-sig_ident_alone
test-quad_ident_mix:  test-quad_ident_alone
test-quad_iso_steady: test-quad_iso_base_steady
test-quad_iso_ramp:   test-quad_iso_base_ramp
test-cal_swap_live:   test-cal_swap_alone
