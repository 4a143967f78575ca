// =============================================================================
// mpsn_common.f : Shared package, include folder and wrappers
// =============================================================================
+incdir+rtl
rtl/mpsn_pkg.sv
rtl/common/mpsn_cdc_sync.sv
rtl/common/mpsn_rst_sync.sv
rtl/common/mpsn_cdc_handshake.sv
rtl/common/mpsn_fifo.sv
rtl/common/mpsn_ram_1p.sv
rtl/common/mpsn_ram_1r1w.sv
rtl/common/mpsn_clock_gate.sv
rtl/common/mpsn_cdc_catch.sv
rtl/common/mpsn_safe_gate.sv
