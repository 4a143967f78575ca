// =============================================================================
// files.f : Wavelength-lock controller model and scoreboard
// =============================================================================
dv/wlock/model/mpsn_wlock_model_pkg.sv
dv/wlock/model/mpsn_wlock_sb.sv
