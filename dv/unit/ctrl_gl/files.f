// =============================================================================
// files.f : Controller netlist test sources, less the netlist
// =============================================================================
-f rtl/mpsn_node.f
-f rtl/mpsn_asap7_models.f
-f dv/tb/mpsn_tb.f
dv/unit/ctrl_gl/mpsn_ctrl_gl_tb.sv
