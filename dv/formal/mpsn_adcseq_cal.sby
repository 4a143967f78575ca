# =============================================================================
# mpsn_adcseq_cal.sby : Exactly-once proof of the result pipeline
# =============================================================================

[tasks]
conv1
conv2
cover

[options]
conv1: mode prove
conv2: mode prove
cover: mode cover
cover: depth 264

[engines]
conv1: abc pdr
conv2: abc pdr
cover: smtbmc yices

[script]
conv1: read_slang -D SYNTHESIS -I . -G NumConv=1 --top mpsn_adcseq_cal_formal mpsn_adcseq_pkg.sv mpsn_ram_1r1w.sv mpsn_adcseq_cal.sv mpsn_adcseq_cal_formal.sv
conv2: read_slang -D SYNTHESIS -I . -G NumConv=2 --top mpsn_adcseq_cal_formal mpsn_adcseq_pkg.sv mpsn_ram_1r1w.sv mpsn_adcseq_cal.sv mpsn_adcseq_cal_formal.sv
cover: read_slang -D SYNTHESIS -I . -G NumConv=2 --top mpsn_adcseq_cal_formal mpsn_adcseq_pkg.sv mpsn_ram_1r1w.sv mpsn_adcseq_cal.sv mpsn_adcseq_cal_formal.sv
prep -top mpsn_adcseq_cal_formal

[files]
rtl/mpsn_assert.svh
rtl/common/mpsn_ram_1r1w.sv
rtl/adcseq/mpsn_adcseq_pkg.sv
rtl/adcseq/mpsn_adcseq_cal.sv
dv/formal/mpsn_adcseq_cal_formal.sv
