# =============================================================================
# mpsn_wlock_macros.tcl : Macro placement of the wavelength-lock controller
# =============================================================================

# The context RAM is a row of register files, each with its signal pins on
# one edge in M4. Left to the macro placer they were placed a few microns
# apart in the core, and the router left spacing and short faults at their
# pins. As in the sequencer unit, each file is placed at the bottom or top
# die edge, turned MY so its pins face east, with a wide gap in front of
# the pins.

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]
set center_x [expr {($core_lx + $core_ux) / 2.0}]

# Positions on 0.432 um, a multiple of the M4 and M5 pitches and the site
proc on_grid {value} {
  return [expr {round($value / 0.432) * 0.432}]
}

set margin 2.0
set pitch  36.0
set regfiles {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend regfiles [$inst getName]
  }
}
set regfiles [lsort -dictionary $regfiles]

# =============================================================================
# Register files
# =============================================================================

# Half along the bottom edge and half along the top edge, centred
set master      [[$block findInst [lindex $regfiles 0]] getMaster]
set file_height [expr {[$master getHeight] / double($dbu)}]
set per_edge    [expr {([llength $regfiles] + 1) / 2}]
set first_x     [expr {$center_x - $per_edge * $pitch / 2.0}]

set index 0
foreach name $regfiles {
  set column [expr {$index % $per_edge}]
  set x [expr {$first_x + $column * $pitch}]
  if {$index < $per_edge} {
    set y [expr {$core_ly + $margin}]
  } else {
    set y [expr {$core_uy - $margin - $file_height}]
  }
  place_macro -macro_name $name -location [list [on_grid $x] [on_grid $y]] -orientation MY
  incr index
}
