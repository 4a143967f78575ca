// =============================================================================
// mpsn_adcseq_scan_props_tb.f : Files of the scan dispatch property test
// =============================================================================
-f rtl/mpsn_common.f
rtl/adcseq/mpsn_adcseq_pkg.sv
rtl/adcseq/mpsn_adcseq_scan.sv
dv/formal/sim/mpsn_adcseq_scan_props_tb.sv
