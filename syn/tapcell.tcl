# =============================================================================
# tapcell.tcl : standard cell rows clear of the macro halos
# =============================================================================

# The halo keeps standard cells off the macro pins and the Metal4 supply pins.
set halo [lindex $::env(MACRO_PLACE_HALO) 0]
cut_rows -halo_width_x $halo -halo_width_y $halo
