# =============================================================================
# mpsn_adcseq_conv.sby : Converter controller conversion and result proofs
# =============================================================================

[tasks]
prove
wait
cover

[options]
prove: mode prove
wait: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
wait: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -I . --top mpsn_adcseq_conv_formal mpsn_adcseq_pkg.sv mpsn_adcseq_conv.sv mpsn_adcseq_conv_formal.sv
wait: read_slang -D SYNTHESIS -I . -G MaxWindow=2 -G MaxSettle=1 -G MaxFail=2 -G MaxShare=2 -G PopWithin=2 -G WaitBound=93 --top mpsn_adcseq_conv_formal mpsn_adcseq_pkg.sv mpsn_adcseq_conv.sv mpsn_adcseq_conv_formal.sv
cover: read_slang -D SYNTHESIS -I . --top mpsn_adcseq_conv_formal mpsn_adcseq_pkg.sv mpsn_adcseq_conv.sv mpsn_adcseq_conv_formal.sv
prep -top mpsn_adcseq_conv_formal

[files]
rtl/mpsn_assert.svh
rtl/adcseq/mpsn_adcseq_pkg.sv
rtl/adcseq/mpsn_adcseq_conv.sv
dv/formal/mpsn_adcseq_conv_formal.sv
