# ============================================================================
# proofs.mk
# Descriptor queue proofs of the context unit
# ============================================================================

FORMAL_CTX := dv/formal/ctx

FORMAL_PROOFS += ctx-queue

FORMAL_ctx-queue := $(FORMAL_CTX)/queue.sby prove unbounded (k-induction), 2 contexts of 4 descriptors
