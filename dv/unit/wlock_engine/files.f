// =============================================================================
// files.f : Wavelength-lock engine unit test
// =============================================================================
-f rtl/mpsn_wlock.f
+incdir+dv/unit/wlock_engine
dv/wlock/model/mpsn_wlock_model_pkg.sv
dv/unit/wlock_engine/mpsn_wlock_engine_tb.sv
