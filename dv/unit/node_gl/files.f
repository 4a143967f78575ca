// =============================================================================
// files.f : Ring node netlist test sources, less the netlist
// =============================================================================
+incdir+rtl
rtl/mpsn_pkg.sv
dv/unit/node_gl/mpsn_node_gl_tb.sv
