# =============================================================================
# mpsn_adcseq_scan.sby : Exactly-once proof of the scan dispatch
# =============================================================================

[tasks]
full
len4
cover

[options]
full: mode prove
len4: mode prove
cover: mode cover
full: depth 1
len4: depth 3
cover: depth 140
cover: skip 128

[engines]
full: smtbmc bitwuzla
len4: smtbmc bitwuzla
cover: smtbmc yices

[script]
full: read_slang -D SYNTHESIS -I . -G MaxLength=128 --top mpsn_adcseq_scan_formal mpsn_adcseq_pkg.sv mpsn_fifo.sv mpsn_adcseq_scan.sv mpsn_adcseq_scan_formal.sv
len4: read_slang -D SYNTHESIS -I . -G MaxLength=4 --top mpsn_adcseq_scan_formal mpsn_adcseq_pkg.sv mpsn_fifo.sv mpsn_adcseq_scan.sv mpsn_adcseq_scan_formal.sv
cover: read_slang -D SYNTHESIS -I . -G MaxLength=4 --top mpsn_adcseq_scan_formal mpsn_adcseq_pkg.sv mpsn_fifo.sv mpsn_adcseq_scan.sv mpsn_adcseq_scan_formal.sv
prep -top mpsn_adcseq_scan_formal

[files]
rtl/mpsn_assert.svh
rtl/common/mpsn_fifo.sv
rtl/adcseq/mpsn_adcseq_pkg.sv
rtl/adcseq/mpsn_adcseq_scan.sv
dv/formal/mpsn_adcseq_scan_formal.sv
