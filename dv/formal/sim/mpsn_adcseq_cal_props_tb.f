// =============================================================================
// mpsn_adcseq_cal_props_tb.f : Files of the result pipeline property test
// =============================================================================
-f rtl/mpsn_common.f
rtl/adcseq/mpsn_adcseq_pkg.sv
rtl/adcseq/mpsn_adcseq_cal.sv
dv/formal/sim/mpsn_adcseq_cal_props_tb.sv
