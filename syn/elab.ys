# ============================================================================
# elab.ys
# Structural elaboration checks of the instance
# ============================================================================
read_slang -f rtl/tnx_top.f --top tnx_top
hierarchy -check -top tnx_top
script syn/elab_checks.ys
