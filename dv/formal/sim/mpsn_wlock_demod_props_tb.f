// =============================================================================
// mpsn_wlock_demod_props_tb.f : Files of the demodulator property test
// =============================================================================
-f rtl/mpsn_common.f
rtl/wlock/mpsn_wlock_pkg.sv
rtl/wlock/mpsn_wlock_demod.sv
dv/formal/sim/mpsn_wlock_demod_props_tb.sv
