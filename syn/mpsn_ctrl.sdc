# =============================================================================
# mpsn_ctrl.sdc : Timing constraints of the controller
# =============================================================================

# =============================================================================
# Clocks
# =============================================================================

create_clock -name clk -period 2222  [get_ports clk_i]
create_clock -name tck -period 20000 [get_ports tck_i]

# The TAP path crosses to the core only through the handshake wrapper
set_clock_groups -asynchronous -group {clk} -group {tck}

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
