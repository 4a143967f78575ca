-f rtl/mpsn_wlock.f
-f dv/wlock/model/files.f
+incdir+dv/wlock/tb
dv/wlock/tb/mpsn_wlock_tb.sv
dv/wlock/tb/mpsn_wlock_tb_sizes.sv
