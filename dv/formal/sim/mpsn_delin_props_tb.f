// =============================================================================
// mpsn_delin_props_tb.f : Files of the delineator property test
// =============================================================================
-f rtl/mpsn_common.f
rtl/common/mpsn_delin.sv
dv/formal/sim/mpsn_delin_props_tb.sv
