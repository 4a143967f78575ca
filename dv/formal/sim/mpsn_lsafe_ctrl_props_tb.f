// =============================================================================
// mpsn_lsafe_ctrl_props_tb.f : Files of the laser control property test
// =============================================================================
-f rtl/mpsn_common.f
rtl/lsafe/mpsn_lsafe_pkg.sv
rtl/lsafe/mpsn_lsafe_ctrl.sv
dv/formal/sim/mpsn_lsafe_ctrl_props_tb.sv
