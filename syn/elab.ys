# =============================================================================
# elab.ys : elaboration checks after read_slang and hierarchy
# =============================================================================

proc
flatten
opt_clean

# Latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Undriven, multiply driven and combinational loops
check -assert
