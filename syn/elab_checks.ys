# ============================================================================
# elab_checks.ys
# Structural checks of an elaborated design
# ============================================================================
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
check -assert -initdrv
