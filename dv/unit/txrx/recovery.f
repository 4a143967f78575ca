// =============================================================================
// recovery.f : Recovery manager testbench sources
// =============================================================================
-f rtl/mpsn_common.f
rtl/ctrl/mpsn_recovery.sv
dv/unit/txrx/mpsn_recovery_tb.sv
