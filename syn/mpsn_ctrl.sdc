# =============================================================================
# mpsn_ctrl.sdc : Timing constraints of the controller
# =============================================================================

# =============================================================================
# Clocks
# =============================================================================

create_clock -name clk -period 2222  [get_ports clk_i]
create_clock -name tck -period 20000 [get_ports tck_i]

# =============================================================================
# TAP crossing
# =============================================================================

# The TAP meets the core only in its two handshake crossings and the session
# synchronizer, so every path between the clocks is a crossing word, flag or
# link reset. Each word must settle within one core cycle, before the far side
# sees its toggle, and each flag before the second stage of its synchronizer.
# The link reset of a crossing is released by whichever side leaves reset
# first, and the same limit keeps its skew between the halves under one core
# cycle. The limit leaves out the clock trees, since the clocks have no phase
# to each other. Hold is not checked across, because each word is held until
# its toggle has been seen.
set core_cycle 2222

set_max_delay $core_cycle -ignore_clock_latency -from [get_clocks clk] -to [get_clocks tck]
set_max_delay $core_cycle -ignore_clock_latency -from [get_clocks tck] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks tck]
set_false_path -hold -from [get_clocks tck] -to [get_clocks clk]

# =============================================================================
# Core ports
# =============================================================================

# APB from the management core and ring links to the first and last node.
# Both sides launch and capture in flops, so each side gets 40 % of the
# period for its logic and wiring.
set core_inputs  [get_ports {paddr_i psel_i penable_i pwrite_i pwdata_i pstrb_i pprot_i \
                             ring_rx_data_i}]
set core_outputs [get_ports {prdata_o pready_o pslverr_o ring_tx_data_o irq_o}]

set_input_delay  -clock clk -max 889 $core_inputs
set_input_delay  -clock clk -min 50  $core_inputs
set_output_delay -clock clk -max 889 $core_outputs
set_output_delay -clock clk -min -50 $core_outputs

# =============================================================================
# TAP ports
# =============================================================================

# The tester drives TMS and TDI on the falling edge of TCK and samples TDO on
# the rising edge, and TDO is launched on the falling edge here.
set_input_delay  -clock tck -clock_fall -max 4000 [get_ports {tms_i tdi_i}]
set_input_delay  -clock tck -clock_fall -min 500  [get_ports {tms_i tdi_i}]
set_output_delay -clock tck -max 4000 [get_ports {tdo_o tdo_en_o}]
set_output_delay -clock tck -min -500 [get_ports {tdo_o tdo_en_o}]

# =============================================================================
# Resets
# =============================================================================

# False path: rst_ni is asynchronous to clk_i and reaches flops only through
# the core reset synchronizer, whose last stage times the release. Its delays
# are given all the same, so that every port has both.
set_input_delay -clock clk -max 889 [get_ports rst_ni]
set_input_delay -clock clk -min 50  [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

# trst_ni reaches the TAP controller without a synchronizer, so it is left
# timed to tck_i for recovery and removal.
set_input_delay -clock tck -max 4000 [get_ports trst_ni]
set_input_delay -clock tck -min 500  [get_ports trst_ni]
