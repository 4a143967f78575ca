// =============================================================================
// mpsn_lsafe_gate_props_tb.f : Files of the output gate property test
// =============================================================================
-f rtl/mpsn_lsafe.f
dv/formal/sim/mpsn_lsafe_gate_props_tb.sv
