// =============================================================================
// files.f : Lock controller, sequencer and safety monitor system test
// =============================================================================
-f rtl/mpsn_wlock.f
-f rtl/mpsn_adcseq.f
-f rtl/mpsn_lsafe.f
+incdir+dv/adcseq/sys
dv/adcseq/sys/mpsn_adcseq_sys_tb.sv
