// =============================================================================
// files.f : Converter sequencer testbench
// =============================================================================
-f rtl/mpsn_adcseq.f
-f dv/adcseq/model/files.f
+incdir+dv/adcseq/tb
dv/adcseq/tb/mpsn_adcseq_tb.sv
dv/adcseq/tb/mpsn_adcseq_tb_sizes.sv
