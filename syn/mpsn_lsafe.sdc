# =============================================================================
# mpsn_lsafe.sdc : Timing constraints of the laser-array safety monitor
# =============================================================================

# =============================================================================
# Clocks
# =============================================================================

create_clock -name clk     -period 2222 [get_ports clk_i]
create_clock -name ref_clk -period 8889 [get_ports ref_clk_i]

# =============================================================================
# Clock domain crossings
# =============================================================================

# The clocks have no phase relation and meet only in two-flop synchronizers
# and in the CLK_LIMIT handshake. The handshake word must settle within one
# core cycle, before the reference side sees its toggle through two flops,
# and each flag and toggle must settle before the second stage of its
# synchronizer samples it. The limit leaves out the clock trees, and hold is
# not checked across, because each word is held until its toggle has been
# acknowledged. A register of one domain that drives a safety output timed
# against the other clock falls under the same limit. The clocks are not put
# in asynchronous clock groups, since a clock group would cut these limits as
# well.
set core_cycle 2222

set_max_delay $core_cycle -ignore_clock_latency -from [get_clocks clk] -to [get_clocks ref_clk]
set_max_delay $core_cycle -ignore_clock_latency -from [get_clocks ref_clk] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks ref_clk]
set_false_path -hold -from [get_clocks ref_clk] -to [get_clocks clk]

# =============================================================================
# Synchronous ports
# =============================================================================

# The APB port faces the management core and the sample port the converter
# sequencer, each flop to flop, so each side gets 40 % of the period.
set sync_inputs  [get_ports {paddr_i psel_i penable_i pwrite_i pwdata_i pstrb_i pprot_i
                             sample_valid_i sample_laser_i sample_kind_i sample_data_i
                             sample_error_i}]
set sync_outputs [get_ports {prdata_o pready_o pslverr_o irq_o}]

set_input_delay  -clock clk -max 889 $sync_inputs
set_input_delay  -clock clk -min 50  $sync_inputs
set_output_delay -clock clk -max 889 $sync_outputs
set_output_delay -clock clk -min -50 $sync_outputs

# =============================================================================
# Safety outputs
# =============================================================================

# The laser drivers are not clocked, so the outputs get no external delay and
# the limits below are port to port. The CLOCK latch drives them from the
# reference domain, so they are timed against ref_clk as well.
set safe_outputs [get_ports {laser_en_o fault_o}]

set_output_delay -clock clk     -max 0 $safe_outputs
set_output_delay -clock clk     -min 0 $safe_outputs
set_output_delay -clock ref_clk -max 0 -add_delay $safe_outputs
set_output_delay -clock ref_clk -min 0 -add_delay $safe_outputs

# =============================================================================
# Trip lines and interlock
# =============================================================================

# A trip line or the interlock sets its catcher through the set pin, and the
# catcher turns the outputs off through the output gate with no clock edge.
# The path is asynchronous and limited to 1 ns port to port, so the inputs
# get no external delay either. Paths through set and reset pins are timed
# only with the arcs below enabled, and without them the limit finds no path.
set sta_preset_clear_arcs_enabled 1

set async_inputs [get_ports {trip_ni interlock_ok_i}]

set_input_delay -clock clk -max 0 $async_inputs
set_input_delay -clock clk -min 0 $async_inputs
set_max_delay 1000 -from $async_inputs -to $safe_outputs

# Through the set pin a trip line reaches the catcher's synchronizer, which
# is its first clocked receiver. The release of the set races clk_i, and a
# late resolution is seen only by that synchronizer and by an output gate
# whose enable register is already low, so removal is not checked either.
set_false_path -from $async_inputs -to [get_cells {u_trip.*meta_q*}]
set_false_path -hold -from $async_inputs

# =============================================================================
# Reset
# =============================================================================

# rst_ni reaches flops only through the two reset synchronizers, whose last
# stages time the release in each domain. It gets delays so that every port
# has a minimum and a maximum, and no path from it is timed.
set_input_delay -clock clk -max 889 [get_ports rst_ni]
set_input_delay -clock clk -min 50  [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

# With the set and reset arcs timed, each domain's reset also reaches data
# pins and outputs through the flops that it clears. That happens only as it
# is asserted, while every flop behind it is held as well, so those paths are
# not timed. The release is still timed at the reset pins.
set_false_path -from [get_cells {u_rst_sync.out_q* u_ref_rst_sync.out_q*}] \
               -to [concat [all_registers -data_pins] [all_outputs]]
