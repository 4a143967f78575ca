// =============================================================================
// files.f : Laser-array checker and limit store testbench
// =============================================================================
-f rtl/mpsn_common.f
rtl/lsafe/mpsn_lsafe_pkg.sv
rtl/lsafe/mpsn_lsafe_limits.sv
rtl/lsafe/mpsn_lsafe_check.sv
dv/unit/lsafe_check/mpsn_lsafe_check_tb.sv
dv/unit/lsafe_check/mpsn_lsafe_check_tb_n1.sv
dv/unit/lsafe_check/mpsn_lsafe_check_tb_n64.sv
