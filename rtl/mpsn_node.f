// =============================================================================
// mpsn_node.f : Ring node sources
// =============================================================================
-f rtl/mpsn_common.f
rtl/node/mpsn_node_pkg.sv
rtl/common/mpsn_delin.sv
rtl/node/mpsn_node_bridge.sv
rtl/node/mpsn_node_regs.sv
rtl/node/mpsn_node_record.sv
rtl/node/mpsn_node_insert.sv
rtl/node/mpsn_node_ring.sv
rtl/node/mpsn_node.sv
