// =============================================================================
// mpsn_adcseq_lock_props_tb.f : Files of the lock intake property test
// =============================================================================
-f rtl/mpsn_common.f
rtl/adcseq/mpsn_adcseq_pkg.sv
rtl/adcseq/mpsn_adcseq_lock.sv
dv/formal/sim/mpsn_adcseq_lock_props_tb.sv
