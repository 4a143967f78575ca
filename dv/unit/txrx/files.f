// =============================================================================
// files.f : Transmitter and receiver loop testbench sources
// =============================================================================
-f rtl/mpsn_common.f
rtl/common/mpsn_delin.sv
rtl/ctrl/mpsn_tx.sv
rtl/ctrl/mpsn_rx.sv
dv/unit/txrx/mpsn_txrx_tb.sv
