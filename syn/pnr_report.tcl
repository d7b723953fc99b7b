# =============================================================================
# pnr_report.tcl : layout figures and slack per corner
# =============================================================================

set block  [ord::get_db_block]
set dbu    [$block getDbUnitsPerMicron]
set out    [open $::env(REPORTS_DIR)/6_pnr.rpt w]
set paths  $::env(REPORTS_DIR)/6_pnr_paths.rpt

proc box_mm2 { box dbu } {
  expr {double([$box dx]) * [$box dy] / $dbu / $dbu / 1.0e6}
}

# -----------------------------------------------------------------------------
# Area and cells
# -----------------------------------------------------------------------------
# Fill and decap cells (spacers) are left out of the cell count.
set physical_only [find_physical_only_masters]
set std_cells 0
set std_area 0.0
set hold_cells 0
set macro_cells 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu / 1.0e6}]
  if { [$master getType] eq "BLOCK" } {
    incr macro_cells
    set macro_area [expr {$macro_area + $area}]
  } elseif {
    [$master getType] ne "CORE_SPACER"
    && [lsearch -exact $physical_only [$master getName]] < 0
  } {
    incr std_cells
    set std_area [expr {$std_area + $area}]
    if { [regexp {(^|/)hold[0-9]+$} [$inst getName]] } {
      incr hold_cells
    }
  }
}
set core_area [box_mm2 [$block getCoreArea] $dbu]
set die_area  [box_mm2 [$block getDieArea] $dbu]

puts $out [format "die_area_mm2        %.4f" $die_area]
puts $out [format "core_area_mm2       %.4f" $core_area]
puts $out [format "macro_cells         %d" $macro_cells]
puts $out [format "macro_area_mm2      %.4f" $macro_area]
puts $out [format "std_cells           %d" $std_cells]
puts $out [format "std_cell_area_mm2   %.4f" $std_area]
puts $out [format "hold_cells          %d" $hold_cells]
puts $out [format "utilization_pct     %.1f" \
  [expr {100.0 * ($std_area + $macro_area) / $core_area}]]

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
# Nets with fewer than two pins need no wire.
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] ne "NULL" } {
    incr routed_nets
  }
}
puts $out [format "signal_nets         %d" $signal_nets]
puts $out [format "routed_nets         %d" $routed_nets]

# -----------------------------------------------------------------------------
# Slack per corner
# -----------------------------------------------------------------------------
file delete $paths
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst [find_timing_paths -path_delay $delay -scenes $corner \
      -group_path_count 1 -sort_by_slack]
    if { [llength $worst] == 0 } {
      utl::error FLW 902 "no $check path at corner $corner"
    }
    set slack [get_property [lindex $worst 0] slack]
    puts $out [format "slack_%s_%-5s      %.3f" $check $corner $slack]
    report_checks -path_delay $delay -scenes $corner -format full_clock_expanded \
      -fields {slew cap fanout} -digits 3 >> $paths
  }
}

close $out
