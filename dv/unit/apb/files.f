--timescale 1ns/1ps
+incdir+rtl
rtl/mpsn_pkg.sv
rtl/ctrl/mpsn_host_pkg.sv
rtl/common/mpsn_ram_1r1w.sv
rtl/ctrl/mpsn_timebase.sv
rtl/ctrl/mpsn_host_router.sv
rtl/ctrl/mpsn_csr.sv
rtl/ctrl/mpsn_apb_slave.sv
dv/unit/apb/mpsn_apb_tb.sv
