# =============================================================================
# synth.tcl : Synthesis of one block with area and slack reports
# =============================================================================

# Arguments
set options [dict create -define "" -threads 1]
foreach {key value} $argv {
  dict set options $key $value
}
foreach key {-top -filelist -sdc -out -libs -dont_use} {
  if {![dict exists $options $key]} {
    puts stderr "synth.tcl: $key is missing"
    exit 2
  }
}
set top [dict get $options -top]
set out [dict get $options -out]
file mkdir $out

# File list, with nested lists, include folders and defines
proc read_list {path} {
  global sources includes defines
  if {![file exists $path]} {
    puts stderr "synth.tcl: file list $path is missing"
    exit 2
  }
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$} $line "" line
    regsub {#.*$} $line "" line
    set words [regexp -all -inline {\S+} $line]
    for {set i 0} {$i < [llength $words]} {incr i} {
      set word [lindex $words $i]
      if {$word eq "-f"} {
        incr i
        read_list [lindex $words $i]
      } elseif {[string match "+incdir+*" $word]} {
        lappend includes {*}[lrange [split $word "+"] 2 end]
      } elseif {[string match "+define+*" $word]} {
        lappend defines {*}[lrange [split $word "+"] 2 end]
      } else {
        lappend sources $word
      }
    }
  }
  close $handle
}

set sources {}
set includes {}
set defines [dict get $options -define]
read_list [dict get $options -filelist]

# Libraries and design
set_thread_count [dict get $options -threads]
foreach lib [dict get $options -libs] {
  read_liberty $lib
}
foreach pattern [dict get $options -dont_use] {
  set_dont_use -quiet $pattern
}

set_design_rules -same_polarity
if {[dict exists $options -resets]} {
  set_reset_inputs [dict get $options -resets]
}

set rtl_options [list -top $top]
foreach dir [lsort -unique $includes] {
  lappend rtl_options -include $dir
}
foreach name $defines {
  lappend rtl_options -define $name
}
read_rtl {*}$rtl_options {*}$sources
link_design $top
read_sdc [dict get $options -sdc]

synthesize -effort medium

# Reports
write_netlist $out/$top.v
report_design_area > $out/area.txt
report_checks -path_count 5 > $out/timing.txt
report_worst_slack -max > $out/slack.txt
report_cell_usage > $out/cells.txt

proc file_text {path} {
  set handle [open $path]
  set text [string trim [read $handle]]
  close $handle
  return $text
}
puts "$top area: [file_text $out/area.txt]"
puts "$top worst setup slack: [file_text $out/slack.txt]"
