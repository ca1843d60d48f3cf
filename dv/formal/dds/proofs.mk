# ============================================================================
# proofs.mk
# Synthesizer ready, withdraw and DAC word range proofs
# ============================================================================

FORMAL_DDS := dv/formal/dds

FORMAL_PROOFS += dds-ctrl dds-lane

FORMAL_dds-ctrl := $(FORMAL_DDS)/ctrl.sby prove unbounded (PDR), full size
FORMAL_dds-lane := $(FORMAL_DDS)/lane.sby prove unbounded (k-induction), four lanes with their ramps and dither
