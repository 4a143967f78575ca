# =============================================================================
# mpsn_wlock_engine.sby : Admission proof of the lock engine
# =============================================================================

[tasks]
chan1
chan4
chan32
cover

[options]
chan1: mode prove
chan1: depth 10
chan4: mode prove
chan4: depth 10
chan32: mode prove
chan32: depth 36
cover: mode cover
cover: depth 30

[engines]
chan1: smtbmc yices
chan4: smtbmc yices
chan32: smtbmc yices
cover: smtbmc yices

[script]
chan1: read_slang -D SYNTHESIS -I . -G NumChannels=1 --top mpsn_wlock_engine_formal mpsn_wlock_pkg.sv mpsn_ram_1r1w.sv mpsn_wlock_demod.sv mpsn_wlock_servo.sv mpsn_wlock_mode.sv mpsn_wlock_engine.sv mpsn_wlock_engine_formal.sv
chan4: read_slang -D SYNTHESIS -I . -G NumChannels=4 --top mpsn_wlock_engine_formal mpsn_wlock_pkg.sv mpsn_ram_1r1w.sv mpsn_wlock_demod.sv mpsn_wlock_servo.sv mpsn_wlock_mode.sv mpsn_wlock_engine.sv mpsn_wlock_engine_formal.sv
chan32: read_slang -D SYNTHESIS -I . -G NumChannels=32 --top mpsn_wlock_engine_formal mpsn_wlock_pkg.sv mpsn_ram_1r1w.sv mpsn_wlock_demod.sv mpsn_wlock_servo.sv mpsn_wlock_mode.sv mpsn_wlock_engine.sv mpsn_wlock_engine_formal.sv
cover: read_slang -D SYNTHESIS -I . -G NumChannels=4 --top mpsn_wlock_engine_formal mpsn_wlock_pkg.sv mpsn_ram_1r1w.sv mpsn_wlock_demod.sv mpsn_wlock_servo.sv mpsn_wlock_mode.sv mpsn_wlock_engine.sv mpsn_wlock_engine_formal.sv
prep -top mpsn_wlock_engine_formal

[files]
rtl/mpsn_assert.svh
rtl/common/mpsn_ram_1r1w.sv
rtl/wlock/mpsn_wlock_pkg.sv
rtl/wlock/mpsn_wlock_demod.sv
rtl/wlock/mpsn_wlock_servo.sv
rtl/wlock/mpsn_wlock_mode.sv
rtl/wlock/mpsn_wlock_engine.sv
dv/formal/mpsn_wlock_engine_formal.sv
