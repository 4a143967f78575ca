# =============================================================================
# mpsn_wlock_regs.sby : Window answer proof of the wavelength-lock registers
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
read_slang -D SYNTHESIS -I . --top mpsn_wlock_regs_formal mpsn_wlock_pkg.sv mpsn_wlock_regs.sv mpsn_wlock_regs_formal.sv
prep -top mpsn_wlock_regs_formal

[files]
rtl/mpsn_assert.svh
rtl/wlock/mpsn_wlock_pkg.sv
rtl/wlock/mpsn_wlock_regs.sv
dv/formal/mpsn_wlock_regs_formal.sv
