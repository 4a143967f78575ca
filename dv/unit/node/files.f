// =============================================================================
// files.f : Ring node testbench sources
// =============================================================================
-f rtl/mpsn_node.f
+incdir+dv/unit/node
dv/tb/mpsn_tb_pkg.sv
dv/unit/node/mpsn_node_tb.sv
dv/unit/node/mpsn_node_once_sva.sv
