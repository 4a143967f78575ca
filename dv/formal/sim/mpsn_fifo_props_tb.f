// =============================================================================
// mpsn_fifo_props_tb.f : Files of the FIFO property test
// =============================================================================
-f rtl/mpsn_common.f
dv/formal/sim/mpsn_fifo_props_tb.sv
