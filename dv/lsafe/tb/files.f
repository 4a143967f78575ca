// =============================================================================
// files.f : Laser safety monitor testbench
// =============================================================================
-f rtl/mpsn_lsafe.f
-f dv/lsafe/model/files.f
+incdir+dv/lsafe/tb
dv/lsafe/tb/mpsn_lsafe_tb.sv
dv/lsafe/tb/mpsn_lsafe_tb_sizes.sv
