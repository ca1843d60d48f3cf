# ============================================================================
# proofs.mk
# Demodulator start queue, capture controller, result FIFO and state proofs
# ============================================================================

FORMAL_DEMOD := dv/formal/demod

FORMAL_PROOFS += demod-queue demod-ctrl demod-fifo demod-states

FORMAL_demod-queue  := $(FORMAL_DEMOD)/queue.sby  prove unbounded (k-induction), 8 slots
FORMAL_demod-ctrl   := $(FORMAL_DEMOD)/ctrl.sby   prove unbounded (k-induction), full size
FORMAL_demod-fifo   := $(FORMAL_DEMOD)/fifo.sby   prove unbounded (k-induction), 4 results
FORMAL_demod-states := $(FORMAL_DEMOD)/states.sby prove unbounded (PDR), full size, inputs free
