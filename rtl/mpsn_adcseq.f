// =============================================================================
// mpsn_adcseq.f : Monitor-converter sequencer sources
// =============================================================================
-f rtl/mpsn_common.f
rtl/adcseq/mpsn_adcseq_pkg.sv
rtl/adcseq/mpsn_adcseq_route.sv
rtl/adcseq/mpsn_adcseq_lock.sv
rtl/adcseq/mpsn_adcseq_scan.sv
rtl/adcseq/mpsn_adcseq_conv.sv
rtl/adcseq/mpsn_adcseq_cal.sv
rtl/adcseq/mpsn_adcseq_regs.sv
rtl/adcseq/mpsn_adcseq.sv
