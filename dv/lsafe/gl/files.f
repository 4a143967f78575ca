// =============================================================================
// files.f : Safety monitor netlist test sources, less the netlist
// =============================================================================
dv/lsafe/gl/mpsn_lsafe_gl_tb.sv
