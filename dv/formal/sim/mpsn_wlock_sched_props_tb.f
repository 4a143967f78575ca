// =============================================================================
// mpsn_wlock_sched_props_tb.f : Files of the scheduler property test
// =============================================================================
-f rtl/mpsn_common.f
rtl/wlock/mpsn_wlock_pkg.sv
rtl/wlock/mpsn_wlock_sched.sv
dv/formal/sim/mpsn_wlock_sched_props_tb.sv
