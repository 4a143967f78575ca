# =============================================================================
# mpsn_lsafe_gate.sby : Output gate proof of the laser-array safety monitor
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
read_slang -D SYNTHESIS -I rtl --top mpsn_lsafe_gate_formal -G NumLasers=2 -G AdcW=10 -G TickCycles=2 -f rtl/mpsn_lsafe.f mpsn_lsafe_gate_formal.sv
prep -top mpsn_lsafe_gate_formal

[files]
rtl rtl
dv/formal/mpsn_lsafe_gate_formal.sv
