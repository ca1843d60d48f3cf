# ============================================================================
# unit.mk
# Unit tests of tnx_dma
# ============================================================================

DMA_BUILD   := $(BUILD)/dma
DMA_SIM     := $(DMA_BUILD)/obj/Vtb_dma
DMA_SOURCES := rtl/tnx_fifo.v rtl/tnx_ram_sp.v $(shell cat rtl/tnx_dma.f) \
               dv/checkers/tnx_dma_checker.sv dv/unit/dma/tb_dma.sv

# Test name, seed and cycles of traffic
DMA_CASES   := dma_random:11:300000 dma_errors:23:300000 dma_stall:37:300000 dma_reset:41:300000 dma_rate:53:20000 \
               dma_shrink:61:200000 dma_tail_answer:67:100000 dma_stray:71:100000 \
               dma_storm:83:300000 dma_reset_hs:89:300000

DMA_TESTS   := $(foreach case,$(DMA_CASES),test-$(word 1,$(subst :, ,$(case))))
UNIT_TESTS  += $(DMA_TESTS)

.PHONY: $(DMA_TESTS)

# A failed build leaves no binary, and every test then reports FAIL
$(DMA_SIM): $(DMA_SOURCES) rtl/tnx_defs.vh dv/unit/dma/unit.mk
	@mkdir -p $(DMA_BUILD)
	@rm -f $(DMA_SIM)
	-$(VERILATOR) --binary --timing --assert -Wno-fatal -j 2 --x-initial unique --timescale 1ns/1ps \
	    +incdir+rtl --top-module tb_dma -Mdir $(DMA_BUILD)/obj -o Vtb_dma \
	    $(DMA_SOURCES) > $(DMA_BUILD)/build.log 2>&1

define DMA_TEST_RULE
test-$(1): $(DMA_SIM)
	@mkdir -p $(BUILD)/results
	@log=$(DMA_BUILD)/$(1).log; result=$(BUILD)/results/$(1).txt; \
	if [ ! -x $(DMA_SIM) ]; then \
	    printf 'FAIL\nbuild failed, see $(DMA_BUILD)/build.log\n' > $$$$result; exit 1; \
	fi; \
	timeout 600 $(DMA_SIM) +verilator+seed+$(2) +verilator+rand+reset+2 \
	    +test=$(patsubst dma_%,%,$(1)) +cycles=$(3) > $$$$log 2>&1; status=$$$$?; \
	figures=$$$$(grep -m1 '^figures:' $$$$log); \
	if [ $$$$status -eq 0 ] && grep -q '^TEST PASS' $$$$log && ! grep -q -e '%Error' -e 'Assertion failed' $$$$log; then \
	    printf 'PASS\n%s\nseed $(2), $(3) cycles of traffic\n' "$$$$figures" > $$$$result; \
	else \
	    { echo FAIL; grep -m5 -e '^ERROR' -e '%Error' -e 'Assertion' -e '^TEST' $$$$log || echo "exit status $$$$status, no verdict"; } > $$$$result; \
	    exit 1; \
	fi
endef

$(foreach case,$(DMA_CASES),$(eval $(call DMA_TEST_RULE,$(word 1,$(subst :, ,$(case))),$(word 2,$(subst :, ,$(case))),$(word 3,$(subst :, ,$(case))))))
