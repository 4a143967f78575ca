// =============================================================================
// files.f : Converter sequencer netlist test sources, less the netlist
// =============================================================================
+incdir+rtl
rtl/common/asap7/fakeregfile_128x64.sv
dv/adcseq/gl/mpsn_adcseq_gl_tb.sv
