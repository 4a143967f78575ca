// =============================================================================
// mpsn_wlock.f : Wavelength-lock controller sources
// =============================================================================
-f rtl/mpsn_common.f
rtl/wlock/mpsn_wlock_pkg.sv
rtl/wlock/mpsn_wlock_regs.sv
rtl/wlock/mpsn_wlock_status.sv
rtl/wlock/mpsn_wlock_sched.sv
rtl/wlock/mpsn_wlock_dac.sv
rtl/wlock/mpsn_wlock_demod.sv
rtl/wlock/mpsn_wlock_servo.sv
rtl/wlock/mpsn_wlock_mode.sv
rtl/wlock/mpsn_wlock_engine.sv
rtl/wlock/mpsn_wlock.sv
