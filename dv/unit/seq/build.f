--timescale 1ns/1ps
-f rtl/mpsn_ctrl.f
dv/unit/seq/mpsn_seq_build_tb.sv
