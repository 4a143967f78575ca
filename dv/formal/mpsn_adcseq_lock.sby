# =============================================================================
# mpsn_adcseq_lock.sby : Exactly-once proof of the lock intake
# =============================================================================

[tasks]
chan2
chan3
cover

[options]
chan2: mode prove
chan3: mode prove
cover: mode cover
chan2: depth 8
chan3: depth 8
cover: depth 10

[engines]
chan2: smtbmc bitwuzla
chan3: smtbmc bitwuzla
cover: smtbmc yices

[script]
chan2: read_slang -D SYNTHESIS -I . -G NumChannels=2 --top mpsn_adcseq_lock_formal mpsn_adcseq_pkg.sv mpsn_fifo.sv mpsn_adcseq_lock.sv mpsn_adcseq_lock_formal.sv
chan3: read_slang -D SYNTHESIS -I . -G NumChannels=3 --top mpsn_adcseq_lock_formal mpsn_adcseq_pkg.sv mpsn_fifo.sv mpsn_adcseq_lock.sv mpsn_adcseq_lock_formal.sv
cover: read_slang -D SYNTHESIS -I . -G NumChannels=3 --top mpsn_adcseq_lock_formal mpsn_adcseq_pkg.sv mpsn_fifo.sv mpsn_adcseq_lock.sv mpsn_adcseq_lock_formal.sv
prep -top mpsn_adcseq_lock_formal

[files]
rtl/mpsn_assert.svh
rtl/common/mpsn_fifo.sv
rtl/adcseq/mpsn_adcseq_pkg.sv
rtl/adcseq/mpsn_adcseq_lock.sv
dv/formal/mpsn_adcseq_lock_formal.sv
