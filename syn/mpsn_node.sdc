# =============================================================================
# mpsn_node.sdc : Timing constraints of the ring node
# =============================================================================

# =============================================================================
# Clocks
# =============================================================================

create_clock -name clk      -period 2222 [get_ports clk_i]
create_clock -name inst_clk -period 8888 [get_ports inst_clk_i]

# The instrument side reaches the ring side only through the bridge crossing
set_clock_groups -asynchronous -group {clk} -group {inst_clk}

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

# False paths: each reset port is asynchronous to its clock and reaches flops
# only through a reset synchronizer, whose last stage times the release. The
# delays are given all the same, so that every port has both.
set_input_delay -clock clk      -max 889  [get_ports rst_ni]
set_input_delay -clock clk      -min 50   [get_ports rst_ni]
set_input_delay -clock inst_clk -max 3555 [get_ports inst_rst_ni]
set_input_delay -clock inst_clk -min 200  [get_ports inst_rst_ni]
set_false_path -from [get_ports {rst_ni inst_rst_ni}]
