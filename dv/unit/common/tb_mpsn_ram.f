// =============================================================================
// tb_mpsn_ram.f : Files of the RAM wrapper test with flop arrays
// =============================================================================
-f rtl/mpsn_common.f
dv/unit/common/tb_mpsn_ram.sv
