// =============================================================================
// mpsn_engine_table_props.f : Ring controller test with the tag table checks
// =============================================================================
-f dv/unit/ring/files.f
dv/formal/sim/mpsn_engine_table_props.sv
