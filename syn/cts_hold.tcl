# =============================================================================
# cts_hold.tcl : extra hold margin at the SRAM inputs
# =============================================================================

# The routed extraction took up to 0.44 ns of hold slack from SRAM inputs on
# long nets at the fast corner against the placement estimate. The macro
# inputs are therefore repaired once more with 0.4 ns more hold uncertainty
# at the macro clock pins than the 0.3 ns of the SDC, which is removed before
# the constraints are written.
set macro_clocks [get_pins -of_objects \
  [get_cells -hierarchical -filter "ref_name =~ RM_IHPSG13_*"] -filter "name == A_CLK"]
set_clock_uncertainty -hold 0.7 $macro_clocks

estimate_parasitics -placement
repair_timing -hold -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -hold_margin $::env(HOLD_SLACK_MARGIN) -match_cell_footprint -verbose
unset_clock_uncertainty -hold $macro_clocks

detailed_placement
check_placement -verbose
estimate_parasitics -placement
