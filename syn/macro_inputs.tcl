# =============================================================================
# macro_inputs.tcl : drivers of SRAM inputs placed beside the macro
# =============================================================================

# A cell that drives one SRAM input pin and nothing else is moved to just
# outside the macro edge in front of its pin, before detailed placement
# legalizes it. Global placement leaves such flops anywhere on the line to
# their source, and the long routed net then took more hold slack than its
# placement estimate.
set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set gap   [expr {round(2.0 * $dbu)}]
set moved 0

foreach macro [$block getInsts] {
  if { [[$macro getMaster] getType] ne "BLOCK" } {
    continue
  }
  set box [$macro getBBox]

  foreach pin [$macro getITerms] {
    set net [$pin getNet]
    if { $net eq "NULL" || ![$pin isInputSignal] || [$net getSigType] ne "SIGNAL" } {
      continue
    }
    if { [llength [$net getBTerms]] != 0 || [llength [$net getITerms]] != 2 } {
      continue
    }

    # Driver of a two-pin net
    set driver "NULL"
    foreach term [$net getITerms] {
      if { [$term isOutputSignal] } {
        set driver [$term getInst]
      }
    }
    if { $driver eq "NULL" || [[$driver getMaster] getType] eq "BLOCK" } {
      continue
    }
    if { [$driver getPlacementStatus] in {FIRM LOCKED COVER} } {
      continue
    }

    # Pins face the cells on the upper or lower macro edge.
    set pin_box [$pin getBBox]
    set x [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
    if { [$pin_box yMin] - [$box yMin] < [$box yMax] - [$pin_box yMax] } {
      set y [expr {[$box yMin] - $gap - [[$driver getMaster] getHeight]}]
    } else {
      set y [expr {[$box yMax] + $gap}]
    }
    $driver setLocation $x $y
    incr moved
  }
}

utl::info FLW 903 "$moved SRAM input drivers placed beside their macro"
