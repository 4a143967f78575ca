// =============================================================================
// mpsn_node_insert_drops_tb.f : Insertion limit test sources
// =============================================================================
-f rtl/mpsn_common.f
rtl/node/mpsn_node_pkg.sv
rtl/node/mpsn_node_insert.sv
dv/mutants/tests/mpsn_node_insert_drops_tb.sv
