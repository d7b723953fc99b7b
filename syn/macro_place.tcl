# =============================================================================
# macro_place.tcl : SRAM macro placement and halos
# =============================================================================

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]
set core_top [expr {double([$core yMax]) / $dbu}]
set core_right [expr {double([$core xMax]) / $dbu}]

set gap 40.0

# -----------------------------------------------------------------------------
# Macro rows
# -----------------------------------------------------------------------------
# Every macro pin is on the lower edge, so the upper row is placed R0 and the
# lower row MX, both with their pins towards the standard cells between them.
# The rows come from the block's file named by GA_MACRO_ROWS, which sets
# upper_row and lower_row: each entry is a master and the part of the
# instance path that picks it out. A rows file may also set
# lower_row_right to end the lower row at the right core edge.
set lower_row_right 0
source $::env(GA_MACRO_ROWS)

proc find_macro { block master_name part } {
  set found {}
  foreach inst [$block getInsts] {
    if {
      [[$inst getMaster] getName] eq $master_name
      && [string first $part [$inst getName]] >= 0
    } {
      lappend found $inst
    }
  }
  if { [llength $found] != 1 } {
    utl::error FLW 901 "macro $master_name in $part: [llength $found] matches"
  }
  return [lindex $found 0]
}

# Lower-left corner of the placed outline at (x, y), whatever the orientation
proc place_at { inst x y orient dbu } {
  $inst setOrient $orient
  $inst setLocation [expr {round($x * $dbu)}] [expr {round($y * $dbu)}]
  set box [$inst getBBox]
  set dx [expr {round($x * $dbu) - [$box xMin]}]
  set dy [expr {round($y * $dbu) - [$box yMin]}]
  set loc [$inst getLocation]
  $inst setLocation [expr {[lindex $loc 0] + $dx}] [expr {[lindex $loc 1] + $dy}]
  $inst setPlacementStatus FIRM
}

# -----------------------------------------------------------------------------
# Placement
# -----------------------------------------------------------------------------
set placed {}

set x $core_x
foreach {master_name part} $upper_row {
  set inst [find_macro $block $master_name $part]
  set master [$inst getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  place_at $inst $x [expr {$core_top - $height}] R0 $dbu
  lappend placed $inst
  set x [expr {$x + $width + $gap}]
}

set x $core_x
if { $lower_row_right } {
  set x [expr {$core_right + $gap}]
  foreach {master_name part} $lower_row {
    set inst [find_macro $block $master_name $part]
    set x [expr {$x - double([[$inst getMaster] getWidth]) / $dbu - $gap}]
  }
}
foreach {master_name part} $lower_row {
  set inst [find_macro $block $master_name $part]
  set width [expr {double([[$inst getMaster] getWidth]) / $dbu}]
  place_at $inst $x $core_y MX $dbu
  lappend placed $inst
  set x [expr {$x + $width + $gap}]
}

foreach inst $placed {
  set box [$inst getBBox]
  puts "macro [$inst getName] [[$inst getMaster] getName] [$inst getOrient]\
    [expr {double([$box xMin]) / $dbu}] [expr {double([$box yMin]) / $dbu}]"
}
