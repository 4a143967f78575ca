# =============================================================================
# mpsn_engine_table.sby : Tag state proof of the tag table
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 14

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -I rtl --top mpsn_engine_table_formal -f rtl/mpsn_ctrl.f mpsn_engine_table_formal.sv
prep -top mpsn_engine_table_formal

[files]
rtl rtl
dv/formal/mpsn_engine_table_formal.sv
