# =============================================================================
# mpsn_ctrl_unit.sdc : Timing constraints of one controller unit
# =============================================================================

# =============================================================================
# Clocks
# =============================================================================

create_clock -name clk -period 2222 [get_ports clk_i]

# Only the TAP unit has the test clock. Its crossings are limited to one core
# cycle as at the controller top, where the reasons are given.
set tap_unit [expr {[llength [get_ports -quiet tck_i]] > 0}]
set core_cycle 2222
if {$tap_unit} {
  create_clock -name tck -period 20000 [get_ports tck_i]
  set_max_delay $core_cycle -ignore_clock_latency -from [get_clocks clk] -to [get_clocks tck]
  set_max_delay $core_cycle -ignore_clock_latency -from [get_clocks tck] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks tck]
  set_false_path -hold -from [get_clocks tck] -to [get_clocks clk]
}

# =============================================================================
# Unit ports
# =============================================================================

# Every core port of a unit meets a flop of a neighbouring unit or of the
# controller top, so each side gets 40 % of the period, as at the top. The
# reset input is timed like the others, because in the controller it comes
# from the last flop of the core reset synchronizer.
set tap_names    {tms_i tdi_i trst_ni tdo_o tdo_en_o}
set core_inputs  {}
set core_outputs {}
foreach port [all_inputs -no_clocks] {
  if {[lsearch -exact $tap_names [get_full_name $port]] < 0} {
    lappend core_inputs $port
  }
}
foreach port [all_outputs] {
  if {[lsearch -exact $tap_names [get_full_name $port]] < 0} {
    lappend core_outputs $port
  }
}

set_input_delay  -clock clk -max 889 $core_inputs
set_input_delay  -clock clk -min 50  $core_inputs
set_output_delay -clock clk -max 889 $core_outputs
set_output_delay -clock clk -min -50 $core_outputs

# =============================================================================
# TAP ports
# =============================================================================

# As at the controller top. trst_ni reaches the TAP controller without a
# synchronizer, so it is timed to tck_i for recovery and removal.
if {$tap_unit} {
  set_input_delay  -clock tck -clock_fall -max 4000 [get_ports {tms_i tdi_i}]
  set_input_delay  -clock tck -clock_fall -min 500  [get_ports {tms_i tdi_i}]
  set_input_delay  -clock tck -max 4000 [get_ports trst_ni]
  set_input_delay  -clock tck -min 500  [get_ports trst_ni]
  set_output_delay -clock tck -max 4000 [get_ports {tdo_o tdo_en_o}]
  set_output_delay -clock tck -min -500 [get_ports {tdo_o tdo_en_o}]
}
