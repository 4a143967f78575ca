-f rtl/mpsn_ctrl.f
-f rtl/mpsn_node.f
-f dv/tb/mpsn_tb.f
dv/tb/mpsn_latency_probe.sv
