# =============================================================================
# signoff.tcl : Corner slacks, routing and DRC of a finished layout
# =============================================================================

# Runs in the flow's environment after the finish step, once a corner, and
# writes one "key value" line a figure to signoff_CORNER.rpt. CORNERS names
# the corner, whose Liberty files alone are read, so the timing graph is
# built from that corner's own cells. The figures that do not depend on a
# corner are taken in the run of the flow's own corner (CORNER). The last
# line is the corner's result, which is "pass" only when every figure below
# was read and met.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  puts "signoff: $spef is missing"
  exit 1
}
read_spef $spef

set corners $::env(CORNERS)
set stem [join $corners _]
set design_wide [expr {$::env(CORNER) in $corners}]

set report_path $::env(REPORTS_DIR)/signoff_$stem.rpt
set report [open $report_path w]
set failures {}

proc record {key value} {
  global report
  puts $report [format "%-24s %s" $key $value]
  puts [format "signoff: %-24s %s" $key $value]
}

# =============================================================================
# Cells and area
# =============================================================================

set block [ord::get_db_block]
if {$design_wide} {
  set cells 0
  set area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
      continue
    }
    incr cells
    set area [expr {$area + [$master getWidth] * [$master getHeight]}]
  }
  set dbu [$block getDbUnitsPerMicron]
  record cells $cells
  record area_um2 [format "%.1f" [expr {$area / ($dbu * $dbu)}]]
}

# =============================================================================
# Slack per corner
# =============================================================================

foreach corner $corners {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  record "setup_ps_$corner" [format "%.1f" $setup]
  record "hold_ps_$corner" [format "%.1f" $hold]
  if {$setup < 0} {
    lappend failures "setup at $corner"
  }
  if {$hold < 0} {
    lappend failures "hold at $corner"
  }
}

# Worst ends of each corner, with the cells on the data path as levels
set paths [open $::env(REPORTS_DIR)/signoff_paths_$stem.rpt w]
puts $paths [format "%-6s %-5s %9s %6s  %s" corner check slack_ps levels "start -> end"]
foreach corner $corners {
  foreach check {max min} {
    foreach path_end [find_timing_paths -path_delay $check -corner $corner \
                        -group_path_count 10 -sort_by_slack] {
      set start [get_full_name [$path_end startpoint]]
      set end [get_full_name [$path_end endpoint]]
      # The pins run from the end back to the start, then down the clock
      set ends [list [get_full_name [get_cells -quiet -of_objects [$path_end startpoint]]] \
                  [get_full_name [get_cells -quiet -of_objects [$path_end endpoint]]]]
      set cells {}
      foreach pin [[$path_end path] pins] {
        if {[get_full_name $pin] eq $start} {
          break
        }
        set cell [get_full_name [get_cells -quiet -of_objects $pin]]
        if {$cell ne "" && $cell ni $ends} {
          lappend cells $cell
        }
      }
      set levels [llength [lsort -unique $cells]]
      puts $paths [format "%-6s %-5s %9.1f %6d  %s -> %s" $corner $check \
                     [expr {[$path_end slack] * 1e12}] $levels $start $end]
    }
  }
}
close $paths

# =============================================================================
# XOR2 and XNOR2 timing groups
# =============================================================================

# The fast-corner file gives each input of these cells an unconditioned group
# beside the two state-dependent ones that the slow file has. A reading of
# both corners builds its graph from the slow cells and passes that group over
# at the fast corner. The groups in this reading's graph are counted.
set xor_inputs [get_pins -quiet -filter "direction == input" \
                  -of_objects [get_cells -quiet -filter "ref_name =~ X*OR2*"]]
set xor_groups 0
foreach pin $xor_inputs {
  incr xor_groups [llength [get_timing_edges -from $pin]]
}
if {$design_wide} {
  record xor_inputs [llength $xor_inputs]
}
record "xor_groups_$stem" $xor_groups

# =============================================================================
# Clock crossings
# =============================================================================

# Every path from one clock to another must end under a delay limit of the
# SDC. Each such end is listed in signoff_crossings_CORNER.rpt with its required
# time, and the worst slack of each corner is recorded. A block with two
# clocks and no path between them fails, because its limits then match
# nothing.
set clocks [all_clocks]
if {[llength $clocks] > 1} {
  set crossings [open $::env(REPORTS_DIR)/signoff_crossings_$stem.rpt w]
  puts $crossings [format "%-6s %9s %9s %9s  %s" corner slack_ps required arrival "end (from -> to)"]
  foreach corner $corners {
    set worst ""
    set ends 0
    foreach from $clocks {
      foreach to $clocks {
        if {$from eq $to} {
          continue
        }
        foreach path_end [find_timing_paths -from $from -to $to -path_delay max -corner $corner \
                            -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack] {
          incr ends
          set slack [expr {[$path_end slack] * 1e12}]
          if {![$path_end is_path_delay]} {
            lappend failures "crossing without a limit at $corner"
            set required none
          } else {
            set required [format "%.1f" [expr {[$path_end data_required_time] * 1e12}]]
          }
          if {$worst eq "" || $slack < $worst} {
            set worst $slack
          }
          puts $crossings [format "%-6s %9.1f %9s %9.1f  %s (%s -> %s)" $corner $slack $required \
                             [expr {[$path_end data_arrival_time] * 1e12}] \
                             [get_full_name [$path_end pin]] [get_name $from] [get_name $to]]
        }
      }
    }
    record "crossing_ends_$corner" $ends
    if {$ends == 0} {
      lappend failures "no crossing paths at $corner"
      record "crossing_ps_$corner" missing
    } else {
      record "crossing_ps_$corner" [format "%.1f" $worst]
      if {$worst < 0} {
        lappend failures "crossing at $corner"
      }
    }
  }
  close $crossings
}

# =============================================================================
# Port-to-port limits
# =============================================================================

# The safety monitor's trip lines and interlock must turn every laser off
# within 1.0 ns at the slow corner, port to port, with no clock edge. The
# limit is the specification's, kept here apart from the SDC so that a
# relaxed constraint cannot pass. Each source must reach every output bit
# it drives as a path under a delay limit, or the timer has lost the set
# pin arcs and the check fails.
set port_limits {
  mpsn_lsafe {
    {trip      trip_ni*        laser_en_o* 1000.0 one}
    {interlock interlock_ok_i  laser_en_o* 1000.0 all}
  }
}

if {$design_wide && [dict exists $port_limits $::env(DESIGN_NAME)]} {
  set slow_corner $::env(CORNER)
  set limit_paths [open $::env(REPORTS_DIR)/signoff_limits.rpt w]
  puts $limit_paths [format "%-10s %-6s %9s %9s  %s" name corner delay_ps limit_ps "start -> end"]
  foreach entry [dict get $port_limits $::env(DESIGN_NAME)] {
    lassign $entry name sources sinks limit fanout
    set from [get_ports -quiet $sources]
    set to [get_ports -quiet $sinks]
    set key "${name}_ps_$slow_corner"
    if {[llength $from] == 0 || [llength $to] == 0} {
      lappend failures "$name ports missing"
      record $key missing
      continue
    }

    # A trip line drives its own laser, the interlock every laser
    # Each pair is timed against both clocks, so its worst path is kept
    set expected [expr {$fanout eq "one" ? [llength $from] : [llength $to]}]
    set pairs [dict create]
    set unlimited 0
    foreach path_end [find_timing_paths -from $from -to $to -path_delay max -corner $slow_corner \
                        -group_path_count 100000 -endpoint_path_count 100 -unique_paths_to_endpoint \
                        -sort_by_slack] {
      set points [$path_end points]
      set delay [expr {([[lindex $points end] arrival] - [[lindex $points 0] arrival]) * 1e12}]
      set pair "[get_full_name [$path_end startpoint]] -> [get_full_name [$path_end endpoint]]"
      if {![dict exists $pairs $pair] || $delay > [dict get $pairs $pair]} {
        dict set pairs $pair $delay
      }
      if {![$path_end is_path_delay]} {
        incr unlimited
      }
    }

    set worst ""
    dict for {pair delay} $pairs {
      if {$worst eq "" || $delay > $worst} {
        set worst $delay
      }
      puts $limit_paths [format "%-10s %-6s %9.1f %9.1f  %s" $name $slow_corner $delay $limit $pair]
    }
    set ends [dict size $pairs]
    record "${name}_paths" "$ends of $expected"
    if {$ends == 0} {
      lappend failures "no $name paths"
      record $key missing
      continue
    }
    record $key [format "%.1f" $worst]
    if {$ends < $expected} {
      lappend failures "$name paths missing"
    }
    if {$unlimited > 0} {
      lappend failures "$name paths without a delay limit"
    }
    if {$worst > $limit} {
      lappend failures "$name over $limit ps"
    }
  }
  close $limit_paths
}

# =============================================================================
# Routing
# =============================================================================

# A signal net with two or more pins and no wire is unrouted, and the
# router writes one "violation type" line a marker, and an empty file
if {$design_wide} {
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins >= 2 && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  record unrouted_nets $unrouted
  if {$unrouted > 0} {
    lappend failures "unrouted nets"
  }

  set drc_path $::env(REPORTS_DIR)/5_route_drc.rpt
  if {![file exists $drc_path]} {
    lappend failures "no router DRC report"
    record drc_violations missing
  } else {
    set handle [open $drc_path]
    set violations [regexp -all -line {violation type} [read $handle]]
    close $handle
    record drc_violations $violations
    if {$violations > 0} {
      lappend failures "router DRC"
    }
  }
}

# =============================================================================
# Result
# =============================================================================

if {[llength $failures] == 0} {
  record "result_$stem" pass
} else {
  record "result_$stem" "fail ([join $failures {, }])"
}
close $report
