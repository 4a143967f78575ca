// =============================================================================
// mpsn_cdc_handshake_props_tb.f : Files of the crossing property test
// =============================================================================
-f rtl/mpsn_common.f
dv/formal/sim/mpsn_cdc_handshake_props_tb.sv
