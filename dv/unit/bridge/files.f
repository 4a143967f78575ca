-f rtl/mpsn_common.f
rtl/node/mpsn_node_bridge.sv
dv/unit/bridge/mpsn_node_bridge_tb.sv
