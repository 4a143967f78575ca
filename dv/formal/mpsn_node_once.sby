# =============================================================================
# mpsn_node_once.sby : Exactly-once proof of the node records
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -I . --top mpsn_node_once_formal mpsn_pkg.sv mpsn_node_pkg.sv mpsn_node_record.sv mpsn_node_once_formal.sv
prep -top mpsn_node_once_formal

[files]
rtl/mpsn_assert.svh
rtl/mpsn_pkg.sv
rtl/node/mpsn_node_pkg.sv
rtl/node/mpsn_node_record.sv
dv/formal/mpsn_node_once_formal.sv
