# ============================================================================
# proofs.mk
# Descriptor queue and state code proofs of the context unit
# ============================================================================

FORMAL_CTX := dv/formal/ctx

FORMAL_PROOFS += ctx-queue ctx-states

FORMAL_ctx-queue  := $(FORMAL_CTX)/queue.sby  prove unbounded (k-induction), 2 contexts of 4 descriptors
FORMAL_ctx-states := $(FORMAL_CTX)/states.sby prove unbounded (k-induction), full size, inputs free
