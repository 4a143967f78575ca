--timescale 1ns/1ps
+incdir+rtl
rtl/mpsn_pkg.sv
rtl/common/mpsn_cdc_sync.sv
rtl/common/mpsn_rst_sync.sv
rtl/common/mpsn_cdc_handshake.sv
rtl/common/mpsn_fifo.sv
rtl/ctrl/mpsn_tap_pkg.sv
rtl/ctrl/mpsn_tap_ctrl.sv
rtl/ctrl/mpsn_tap_store.sv
rtl/ctrl/mpsn_tap_core.sv
rtl/ctrl/mpsn_tap.sv
dv/unit/tap/mpsn_tap_tb.sv
