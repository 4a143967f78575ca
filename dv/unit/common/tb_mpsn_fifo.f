// =============================================================================
// tb_mpsn_fifo.f : Files of the mpsn_fifo unit test
// =============================================================================
-f rtl/mpsn_common.f
dv/unit/common/tb_mpsn_fifo.sv
