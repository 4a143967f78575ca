# =============================================================================
# mpsn_node.sdc : Timing constraints of the ring node
# =============================================================================

# =============================================================================
# Clocks
# =============================================================================

create_clock -name clk      -period 2222 [get_ports clk_i]
create_clock -name inst_clk -period 8888 [get_ports inst_clk_i]

# =============================================================================
# Bridge crossing
# =============================================================================

# The two clocks meet only in the bridge, and every path between them is a
# crossing word or flag. The request and result words must settle within one
# core cycle, before the far side sees their toggle, and so must each flag
# before the second stage of its synchronizer. The raise hold ends at the
# clear of a reset synchronizer of the instrument clock, and the ring side
# waits a fixed number of core cycles after setting it, of which the first is
# for the hold to arrive. The limit leaves out the clock trees, since the
# clocks have no phase to each other. Hold and removal are not checked
# across, because each word is held until its toggle has been seen and the
# raise hold is released through its synchronizer.
set core_cycle 2222

set_max_delay $core_cycle -ignore_clock_latency -from [get_clocks clk] -to [get_clocks inst_clk]
set_max_delay $core_cycle -ignore_clock_latency -from [get_clocks inst_clk] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks inst_clk]
set_false_path -hold -from [get_clocks inst_clk] -to [get_clocks clk]

# =============================================================================
# Core ports
# =============================================================================

# Ring links run flop to flop between neighbouring nodes, so each side gets
# 40 % of the period for its logic and wiring. The node address is a strap.
set core_inputs  [get_ports {node_id_i ring_data_i}]
set core_outputs [get_ports {ring_data_o}]

set_input_delay  -clock clk -max 889 $core_inputs
set_input_delay  -clock clk -min 50  $core_inputs
set_output_delay -clock clk -max 889 $core_outputs
set_output_delay -clock clk -min -50 $core_outputs

# =============================================================================
# Instrument ports
# =============================================================================

set inst_inputs  [get_ports {inst_ack_i inst_rdata_i inst_side_effect_i}]
set inst_outputs [get_ports {inst_req_o inst_write_o inst_addr_o inst_wdata_o}]

set_input_delay  -clock inst_clk -max 3555 $inst_inputs
set_input_delay  -clock inst_clk -min 200  $inst_inputs
set_output_delay -clock inst_clk -max 3555 $inst_outputs
set_output_delay -clock inst_clk -min -200 $inst_outputs

# =============================================================================
# Resets
# =============================================================================

# Each reset port is asynchronous to its clock and reaches flops only through
# reset synchronizers, whose last stage times the release. rst_ni feeds the
# node's own synchronizer, whose output reaches the instrument side under the
# crossing limit above. inst_rst_ni feeds one synchronizer on each side of the
# bridge, which takes the skew between the two to be under one core cycle, so
# each branch must arrive within one core cycle of the port. The delays are
# given all the same, so that every port has both. Removal is not checked
# from either port.
set_input_delay -clock clk      -max 889  [get_ports rst_ni]
set_input_delay -clock clk      -min 50   [get_ports rst_ni]
set_input_delay -clock inst_clk -max 3555 [get_ports inst_rst_ni]
set_input_delay -clock inst_clk -min 200  [get_ports inst_rst_ni]
set_false_path -from [get_ports rst_ni]
set_max_delay [expr {3555 + $core_cycle}] -ignore_clock_latency -from [get_ports inst_rst_ni]
set_false_path -hold -from [get_ports inst_rst_ni]
