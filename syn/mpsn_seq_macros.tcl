# =============================================================================
# mpsn_seq_macros.tcl : Macro placement of the sequencer unit
# =============================================================================

# Every macro has all its signal pins on one edge in M4, next to the ends of
# its own M4 power straps. Left to the macro placer, the register files were
# placed a few microns apart, and the router could not close the pin access
# there. Each macro is therefore placed at a die edge with its pins turned
# towards the core and at least 30 um of core in front of them.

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
set rams {}
set regfiles {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  switch -glob [$master getName] {
    fakeram_* {lappend rams [$inst getName]}
    fakeregfile_* {lappend regfiles [$inst getName]}
  }
}
set rams [lsort $rams]
set regfiles [lsort $regfiles]

# =============================================================================
# List RAMs
# =============================================================================

# Two on each side edge, one at the bottom and one at the top
set ram_master [[[$block findInst [lindex $rams 0]] getMaster] getName]
set ram_width  [expr {[[[$block findInst [lindex $rams 0]] getMaster] getWidth] / double($dbu)}]
set ram_height [expr {[[[$block findInst [lindex $rams 0]] getMaster] getHeight] / double($dbu)}]
set ram_places [list \
  [list [expr {$core_lx + $margin}] [expr {$core_ly + $margin}] MY] \
  [list [expr {$core_lx + $margin}] [expr {$core_uy - $margin - $ram_height}] MY] \
  [list [expr {$core_ux - $margin - $ram_width}] [expr {$core_ly + $margin}] R0] \
  [list [expr {$core_ux - $margin - $ram_width}] [expr {$core_uy - $margin - $ram_height}] R0]]

foreach name $rams place $ram_places {
  lassign $place x y orientation
  place_macro -macro_name $name -location [list [on_grid $x] [on_grid $y]] -orientation $orientation
}

# =============================================================================
# Queue register files
# =============================================================================

# Pairs at the bottom and top edges, all turned MY. Turned R0, with the pins
# on the west edge, the register files left over 500 short and end-of-line
# faults at their pins, while the list RAMs in R0 routed clean.
set file_width  [expr {[[[$block findInst [lindex $regfiles 0]] getMaster] getWidth] / double($dbu)}]
set file_height [expr {[[[$block findInst [lindex $regfiles 0]] getMaster] getHeight] / double($dbu)}]
set file_places [list \
  [list [expr {$center_x - 30.0 - $file_width}] [expr {$core_ly + $margin}] MY] \
  [list [expr {$center_x + 20.0}] [expr {$core_ly + $margin}] MY] \
  [list [expr {$center_x - 30.0 - $file_width}] [expr {$core_uy - $margin - $file_height}] MY] \
  [list [expr {$center_x + 20.0}] [expr {$core_uy - $margin - $file_height}] MY]]

foreach name $regfiles place $file_places {
  lassign $place x y orientation
  place_macro -macro_name $name -location [list [on_grid $x] [on_grid $y]] -orientation $orientation
}
