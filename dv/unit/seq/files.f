--timescale 1ns/1ps
+incdir+rtl
rtl/mpsn_pkg.sv
rtl/ctrl/mpsn_host_pkg.sv
rtl/ctrl/mpsn_seq_pkg.sv
rtl/common/mpsn_ram_1p.sv
rtl/common/mpsn_ram_1r1w.sv
rtl/ctrl/mpsn_host_router.sv
rtl/ctrl/mpsn_csr.sv
rtl/ctrl/mpsn_apb_slave.sv
rtl/ctrl/mpsn_seq_issue.sv
rtl/ctrl/mpsn_seq_queue.sv
rtl/ctrl/mpsn_seq.sv
dv/unit/seq/mpsn_seq_tb.sv
