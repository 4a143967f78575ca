// =============================================================================
// mpsn_lsafe_chain_props_tb.f : Files of the checker chain property test
// =============================================================================
-f rtl/mpsn_common.f
rtl/lsafe/mpsn_lsafe_pkg.sv
rtl/lsafe/mpsn_lsafe_limits.sv
rtl/lsafe/mpsn_lsafe_check.sv
rtl/lsafe/mpsn_lsafe_ctrl.sv
dv/formal/sim/mpsn_lsafe_chain_props_tb.sv
