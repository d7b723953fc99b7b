# =============================================================================
# elab.ys : whole-design elaboration check
# =============================================================================

read_slang -f rtl/ga_acq.f --top ga_acq
hierarchy -check -top ga_acq
proc
flatten
opt_clean

# Latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Undriven, multiply driven and combinational loops
check -assert
