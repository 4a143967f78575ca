// =============================================================================
// tb_mpsn_ram_macros.f : Files of the RAM wrapper test with ASAP7 macros
// =============================================================================
+define+MPSN_ASAP7_MACROS
-f rtl/mpsn_common.f
-f rtl/mpsn_asap7_models.f
dv/unit/common/tb_mpsn_ram.sv
