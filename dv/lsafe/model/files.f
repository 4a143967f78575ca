// =============================================================================
// files.f : Laser safety monitor model and scoreboard
// =============================================================================
dv/lsafe/model/mpsn_lsafe_model_pkg.sv
dv/lsafe/model/mpsn_lsafe_sb.sv
