# =============================================================================
# mpsn_fifo.sby : Order and count proofs of the FIFO
# =============================================================================

[tasks]
depth2
depth4
depth5
cover

[options]
depth2: mode prove
depth4: mode prove
depth5: mode prove
cover: mode cover
cover: depth 20

[engines]
depth2: abc pdr
depth4: abc pdr
depth5: abc pdr
cover: smtbmc yices

[script]
depth2: read_slang -D SYNTHESIS -I . -G Depth=2 --top mpsn_fifo_formal mpsn_fifo.sv mpsn_fifo_formal.sv
depth4: read_slang -D SYNTHESIS -I . -G Depth=4 --top mpsn_fifo_formal mpsn_fifo.sv mpsn_fifo_formal.sv
depth5: read_slang -D SYNTHESIS -I . -G Depth=5 --top mpsn_fifo_formal mpsn_fifo.sv mpsn_fifo_formal.sv
cover: read_slang -D SYNTHESIS -I . -G Depth=5 --top mpsn_fifo_formal mpsn_fifo.sv mpsn_fifo_formal.sv
prep -top mpsn_fifo_formal

[files]
rtl/mpsn_assert.svh
rtl/common/mpsn_fifo.sv
dv/formal/mpsn_fifo_formal.sv
