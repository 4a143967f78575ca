rtl/mpsn_pkg.sv
dv/tb/mpsn_tb_pkg.sv
dv/tests/mpsn_pkt_vectors_tb.sv
