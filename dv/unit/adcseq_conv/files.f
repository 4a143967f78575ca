// =============================================================================
// files.f : Converter controller testbench
// =============================================================================
-f rtl/mpsn_common.f
rtl/adcseq/mpsn_adcseq_pkg.sv
rtl/adcseq/mpsn_adcseq_conv.sv
dv/unit/adcseq_conv/mpsn_adcseq_conv_tb.sv
