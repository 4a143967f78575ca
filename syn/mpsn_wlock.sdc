# =============================================================================
# mpsn_wlock.sdc : Timing constraints of the wavelength-lock controller
# =============================================================================

# =============================================================================
# Clock
# =============================================================================

create_clock -name clk -period 2222 [get_ports clk_i]

# =============================================================================
# Synchronous ports
# =============================================================================

# The APB port faces the management core and the converter ports face the
# ADC and DAC interfaces, each flop to flop, so each side gets 40 % of the
# period for its logic and wiring.
set sync_inputs  [get_ports {paddr_i psel_i penable_i pwrite_i pwdata_i pstrb_i pprot_i
                             adc_req_ready_i adc_rsp_valid_i adc_rsp_tag_i adc_rsp_data_i
                             adc_rsp_error_i dac_ready_i}]
set sync_outputs [get_ports {prdata_o pready_o pslverr_o adc_req_valid_o adc_req_chan_o
                             adc_req_tag_o dac_valid_o dac_chan_o dac_code_o locked_o irq_o}]

set_input_delay  -clock clk -max 889 $sync_inputs
set_input_delay  -clock clk -min 50  $sync_inputs
set_output_delay -clock clk -max 889 $sync_outputs
set_output_delay -clock clk -min -50 $sync_outputs

# =============================================================================
# Asynchronous inputs
# =============================================================================

# hold_i has no timing relation to clk_i and enters through a two-stage
# synchronizer, and rst_ni reaches flops only through the reset synchronizer,
# whose last stage times the release. Both get delays so that every port has
# a minimum and a maximum, and neither path is timed.
set async_inputs [get_ports {hold_i rst_ni}]

set_input_delay -clock clk -max 889 $async_inputs
set_input_delay -clock clk -min 50  $async_inputs
set_false_path -from $async_inputs
