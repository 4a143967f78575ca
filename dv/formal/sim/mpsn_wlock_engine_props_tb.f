// =============================================================================
// mpsn_wlock_engine_props_tb.f : Files of the engine property test
// =============================================================================
-f rtl/mpsn_common.f
rtl/wlock/mpsn_wlock_pkg.sv
rtl/wlock/mpsn_wlock_demod.sv
rtl/wlock/mpsn_wlock_servo.sv
rtl/wlock/mpsn_wlock_mode.sv
rtl/wlock/mpsn_wlock_engine.sv
dv/formal/sim/mpsn_wlock_engine_props_tb.sv
