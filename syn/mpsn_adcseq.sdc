# =============================================================================
# mpsn_adcseq.sdc : Timing constraints of the converter sequencer
# =============================================================================

# =============================================================================
# Clock
# =============================================================================

create_clock -name clk -period 2222 [get_ports clk_i]

# =============================================================================
# Synchronous ports
# =============================================================================

# The APB port faces the management core, the client ports face the
# wavelength-lock controller and the safety monitor, and the converter ports
# face the macros' own retiming wrappers, each flop to flop, so each side
# gets 40 % of the period for its logic and wiring.
set sync_inputs  [get_ports {paddr_i psel_i penable_i pwrite_i pwdata_i pstrb_i pprot_i
                             lock_req_valid_i lock_req_chan_i lock_req_tag_i
                             conv_eoc_i conv_data_i}]
set sync_outputs [get_ports {prdata_o pready_o pslverr_o lock_req_ready_o
                             lock_rsp_valid_o lock_rsp_tag_o lock_rsp_data_o lock_rsp_error_o
                             safe_valid_o safe_laser_o safe_kind_o safe_data_o safe_error_o
                             conv_sel_o conv_start_o conv_abort_o irq_o}]

set_input_delay  -clock clk -max 889 $sync_inputs
set_input_delay  -clock clk -min 50  $sync_inputs
set_output_delay -clock clk -max 889 $sync_outputs
set_output_delay -clock clk -min -50 $sync_outputs

# =============================================================================
# Asynchronous reset
# =============================================================================

# rst_ni reaches flops only through the reset synchronizer, whose last stage
# times the release. It gets delays so that every port has a minimum and a
# maximum, and the path is not timed.
set async_inputs [get_ports {rst_ni}]

set_input_delay -clock clk -max 889 $async_inputs
set_input_delay -clock clk -min 50  $async_inputs
set_false_path -from $async_inputs
