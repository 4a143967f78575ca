// =============================================================================
// tb_mpsn_cdc_handshake.f : Files of the mpsn_cdc_handshake unit test
// =============================================================================
-f rtl/mpsn_common.f
dv/unit/common/tb_mpsn_cdc_handshake.sv
