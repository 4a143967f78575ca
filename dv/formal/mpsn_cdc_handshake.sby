# =============================================================================
# mpsn_cdc_handshake.sby : Transfer proof of the clock crossing
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 80
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -I . --top mpsn_cdc_handshake_formal mpsn_cdc_sync.sv mpsn_rst_sync.sv mpsn_cdc_handshake.sv mpsn_cdc_handshake_formal.sv
prep -top mpsn_cdc_handshake_formal

[files]
rtl/mpsn_assert.svh
rtl/common/mpsn_cdc_sync.sv
rtl/common/mpsn_rst_sync.sv
rtl/common/mpsn_cdc_handshake.sv
dv/formal/mpsn_cdc_handshake_formal.sv
