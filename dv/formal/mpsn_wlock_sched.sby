# =============================================================================
# mpsn_wlock_sched.sby : Request lifetime proof of the scheduler
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -I . -G NumChannels=3 -G MaxTimeout=6 --top mpsn_wlock_sched_formal mpsn_wlock_pkg.sv mpsn_wlock_sched.sv mpsn_wlock_sched_formal.sv
prep -top mpsn_wlock_sched_formal

[files]
rtl/mpsn_assert.svh
rtl/wlock/mpsn_wlock_pkg.sv
rtl/wlock/mpsn_wlock_sched.sv
dv/formal/mpsn_wlock_sched_formal.sv
