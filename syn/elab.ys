# ============================================================================
# elab.ys
# Structural elaboration checks of the instance
# ============================================================================
read_slang -f rtl/tnx_top.f --top tnx_top
hierarchy -check -top tnx_top
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
check -assert -initdrv
