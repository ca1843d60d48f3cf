# ============================================================================
# proofs.mk
# Proofs of the context unit
# ============================================================================

FORMAL_CTX := dv/formal/ctx

FORMAL_PROOFS += ctx-queue ctx-states ctx-prep ctx-prep-reach ctx-late ctx-late-reach

FORMAL_ctx-queue      := $(FORMAL_CTX)/queue.sby  prove unbounded (k-induction), 2 contexts of 4 descriptors
FORMAL_ctx-states     := $(FORMAL_CTX)/states.sby prove unbounded (k-induction), full size, inputs free
FORMAL_ctx-prep       := $(FORMAL_CTX)/prep.sby   prove unbounded (k-induction), 2 contexts, inputs free
FORMAL_ctx-prep-reach := $(FORMAL_CTX)/prep.sby   reach cover, preparations 29 cycles apart within 70 cycles
FORMAL_ctx-late       := $(FORMAL_CTX)/late.sby   prove unbounded (k-induction), 2 contexts, engine rules assumed
FORMAL_ctx-late-reach := $(FORMAL_CTX)/late.sby   reach cover, late first points of both contexts within 70 cycles
