// =============================================================================
// files.f : Converter sequencer model and scoreboard
// =============================================================================
dv/adcseq/model/mpsn_adcseq_model_pkg.sv
dv/adcseq/model/mpsn_adcseq_sb.sv
