-f dv/tb/mpsn_tb_top.f
dv/tb/mpsn_tb_reduced.sv
