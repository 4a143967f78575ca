# =============================================================================
# mpsn_wlock_demod.sby : Kept-sample proof of the demodulator
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -I . --top mpsn_wlock_demod_formal mpsn_wlock_pkg.sv mpsn_wlock_demod.sv mpsn_wlock_demod_formal.sv
prep -top mpsn_wlock_demod_formal

[files]
rtl/mpsn_assert.svh
rtl/wlock/mpsn_wlock_pkg.sv
rtl/wlock/mpsn_wlock_demod.sv
dv/formal/mpsn_wlock_demod_formal.sv
