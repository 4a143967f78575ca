// =============================================================================
// files.f : Files of the error log unit test
// =============================================================================
+incdir+rtl
rtl/mpsn_pkg.sv
rtl/ctrl/mpsn_host_pkg.sv
rtl/ctrl/mpsn_fault_pkg.sv
rtl/ctrl/mpsn_error_log.sv
rtl/ctrl/mpsn_csr.sv
dv/unit/errlog/mpsn_errlog_tb.sv
