// =============================================================================
// files.f : Ring node smoke test sources
// =============================================================================
-f rtl/mpsn_node.f
dv/unit/node_smoke/mpsn_node_smoke_tb.sv
