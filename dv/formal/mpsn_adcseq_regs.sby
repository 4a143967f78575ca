# =============================================================================
# mpsn_adcseq_regs.sby : Access rule proof of the sequencer registers
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -I . --top mpsn_adcseq_regs_formal mpsn_adcseq_pkg.sv mpsn_adcseq_regs.sv mpsn_adcseq_regs_formal.sv
prep -top mpsn_adcseq_regs_formal

[files]
rtl/mpsn_assert.svh
rtl/adcseq/mpsn_adcseq_pkg.sv
rtl/adcseq/mpsn_adcseq_regs.sv
dv/formal/mpsn_adcseq_regs_formal.sv
