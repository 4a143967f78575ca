// =============================================================================
// mpsn_wlock_regs_props_tb.f : Files of the register block property test
// =============================================================================
-f rtl/mpsn_common.f
rtl/wlock/mpsn_wlock_pkg.sv
rtl/wlock/mpsn_wlock_regs.sv
dv/formal/sim/mpsn_wlock_regs_props_tb.sv
