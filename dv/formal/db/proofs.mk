# ============================================================================
# proofs.mk
# Limit load request proof
# ============================================================================

FORMAL_DB := dv/formal/db

FORMAL_PROOFS += db-limit db-limit-reach

FORMAL_db-limit       := $(FORMAL_DB)/limit.sby prove unbounded (k-induction), limit store with the read master, AXI4 read rules assumed
FORMAL_db-limit-reach := $(FORMAL_DB)/limit.sby reach cover, a beat taken and a burst ended within 30 cycles
