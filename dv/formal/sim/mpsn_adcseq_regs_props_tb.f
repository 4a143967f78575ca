// =============================================================================
// mpsn_adcseq_regs_props_tb.f : Files of the sequencer register property test
// =============================================================================
-f rtl/mpsn_common.f
rtl/adcseq/mpsn_adcseq_pkg.sv
rtl/adcseq/mpsn_adcseq_regs.sv
dv/formal/sim/mpsn_adcseq_regs_props_tb.sv
