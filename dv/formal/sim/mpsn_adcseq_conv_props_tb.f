// =============================================================================
// mpsn_adcseq_conv_props_tb.f : Files of the converter controller property test
// =============================================================================
-f rtl/mpsn_common.f
rtl/adcseq/mpsn_adcseq_pkg.sv
rtl/adcseq/mpsn_adcseq_conv.sv
dv/formal/sim/mpsn_adcseq_conv_props_tb.sv
