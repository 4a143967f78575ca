// =============================================================================
// mpsn_node_pass_final_tb.f : Pass-through test sources
// =============================================================================
-f rtl/mpsn_node.f
dv/tb/mpsn_tb_pkg.sv
dv/mutants/tests/mpsn_node_pass_final_tb.sv
