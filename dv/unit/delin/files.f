// =============================================================================
// files.f : Delineator testbench sources
// =============================================================================
-f rtl/mpsn_common.f
rtl/common/mpsn_delin.sv
dv/unit/delin/mpsn_delin_tb.sv
