# =============================================================================
# mpsn_lsafe_ctrl.sby : Laser state safety proofs of the laser control
# =============================================================================

[tasks]
n2
n3
n4
cover

[options]
n2: mode prove
n3: mode prove
n4: mode prove
cover: mode cover
cover: depth 20

[engines]
n2: abc pdr
n3: abc pdr
n4: abc pdr
cover: smtbmc yices

[script]
n2: read_slang -D SYNTHESIS -I . -G NumLasers=2 --top mpsn_lsafe_ctrl_formal mpsn_lsafe_pkg.sv mpsn_lsafe_ctrl.sv mpsn_lsafe_ctrl_formal.sv
n3: read_slang -D SYNTHESIS -I . -G NumLasers=3 --top mpsn_lsafe_ctrl_formal mpsn_lsafe_pkg.sv mpsn_lsafe_ctrl.sv mpsn_lsafe_ctrl_formal.sv
n4: read_slang -D SYNTHESIS -I . -G NumLasers=4 --top mpsn_lsafe_ctrl_formal mpsn_lsafe_pkg.sv mpsn_lsafe_ctrl.sv mpsn_lsafe_ctrl_formal.sv
cover: read_slang -D SYNTHESIS -I . -G NumLasers=2 --top mpsn_lsafe_ctrl_formal mpsn_lsafe_pkg.sv mpsn_lsafe_ctrl.sv mpsn_lsafe_ctrl_formal.sv
prep -top mpsn_lsafe_ctrl_formal

[files]
rtl/mpsn_assert.svh
rtl/lsafe/mpsn_lsafe_pkg.sv
rtl/lsafe/mpsn_lsafe_ctrl.sv
dv/formal/mpsn_lsafe_ctrl_formal.sv
