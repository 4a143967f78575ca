// =============================================================================
// mpsn_lsafe.f : Laser-array safety monitor sources
// =============================================================================
-f rtl/mpsn_common.f
rtl/lsafe/mpsn_lsafe_pkg.sv
rtl/lsafe/mpsn_lsafe_limits.sv
rtl/lsafe/mpsn_lsafe_check.sv
rtl/lsafe/mpsn_lsafe_ctrl.sv
rtl/lsafe/mpsn_lsafe_events.sv
rtl/lsafe/mpsn_lsafe_regs.sv
rtl/lsafe/mpsn_lsafe_trip.sv
rtl/lsafe/mpsn_lsafe_clkmon.sv
rtl/lsafe/mpsn_lsafe.sv
