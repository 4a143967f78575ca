# =============================================================================
# mpsn_delin.sby : Lock rule proof of the delineator
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 60

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -I . --top mpsn_delin_formal mpsn_pkg.sv mpsn_delin.sv mpsn_delin_formal.sv
prep -top mpsn_delin_formal

[files]
rtl/mpsn_assert.svh
rtl/mpsn_pkg.sv
rtl/common/mpsn_delin.sv
dv/formal/mpsn_delin_formal.sv
