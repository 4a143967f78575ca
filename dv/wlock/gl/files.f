// =============================================================================
// files.f : Wavelength-lock netlist test sources, less the netlist
// =============================================================================
+incdir+rtl
+define+MPSN_WLOCK_NETLIST
rtl/wlock/mpsn_wlock_pkg.sv
-f rtl/mpsn_asap7_models.f
-f dv/wlock/model/files.f
+incdir+dv/wlock/tb
dv/wlock/tb/mpsn_wlock_tb.sv
dv/wlock/gl/mpsn_wlock_gl_tb.sv
