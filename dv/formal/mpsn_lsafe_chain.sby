# =============================================================================
# mpsn_lsafe_chain.sby : Over-limit shutdown proof of the checker chain
# =============================================================================

[tasks]
n2
n3
cover

[options]
n2: mode prove
n3: mode prove
cover: mode cover
cover: depth 16

[engines]
n2: abc pdr
n3: abc pdr
cover: smtbmc yices

[script]
n2: read_slang -D SYNTHESIS -I . -G NumLasers=2 --top mpsn_lsafe_chain_formal mpsn_lsafe_pkg.sv mpsn_lsafe_limits.sv mpsn_lsafe_check.sv mpsn_lsafe_ctrl.sv mpsn_lsafe_chain_formal.sv
n3: read_slang -D SYNTHESIS -I . -G NumLasers=3 --top mpsn_lsafe_chain_formal mpsn_lsafe_pkg.sv mpsn_lsafe_limits.sv mpsn_lsafe_check.sv mpsn_lsafe_ctrl.sv mpsn_lsafe_chain_formal.sv
cover: read_slang -D SYNTHESIS -I . -G NumLasers=2 --top mpsn_lsafe_chain_formal mpsn_lsafe_pkg.sv mpsn_lsafe_limits.sv mpsn_lsafe_check.sv mpsn_lsafe_ctrl.sv mpsn_lsafe_chain_formal.sv
prep -top mpsn_lsafe_chain_formal

[files]
rtl/mpsn_assert.svh
rtl/lsafe/mpsn_lsafe_pkg.sv
rtl/lsafe/mpsn_lsafe_limits.sv
rtl/lsafe/mpsn_lsafe_check.sv
rtl/lsafe/mpsn_lsafe_ctrl.sv
dv/formal/mpsn_lsafe_chain_formal.sv
