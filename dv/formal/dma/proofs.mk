# ============================================================================
# proofs.mk
# Proofs of the result rings and credits
# ============================================================================

FORMAL_DMA := dv/formal/dma

FORMAL_PROOFS += dma-credit dma-order dma-drain

FORMAL_dma-credit := $(FORMAL_DMA)/rings.sby credit unbounded (k-induction), 2 contexts, 4 record slots, rings of 4 to 32, tail moved back on rings of 16 and 32
FORMAL_dma-order  := $(FORMAL_DMA)/rings.sby order  unbounded (k-induction), 2 contexts, 4 record slots, OKAY responses only
FORMAL_dma-drain  := $(FORMAL_DMA)/rings.sby drain  unbounded (k-induction), 2 contexts, 4 record slots, progress within 24 cycles
