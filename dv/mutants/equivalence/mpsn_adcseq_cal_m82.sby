# =============================================================================
# mpsn_adcseq_cal_m82.sby : Equivalence proof of mutant row M82
# =============================================================================

[tasks]
conv1
conv2

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_verilog -formal <<END
module mpsn_first_cycle (output first_o);
  assign first_o = $initstate;
endmodule
END
exec -expect-return 0 -- sed -e 's/^\( *assign s4_good = s4_valid_q\) \&\& \(!s4_error_q;\)$/\1 || \2/' -e 's/^module mpsn_adcseq_cal$/module mpsn_adcseq_cal_m82/' mpsn_adcseq_cal.sv > mpsn_adcseq_cal_m82.sv
exec -expect-return 0 -expect-stdout ^1$ -- grep -c -F 'assign s4_good = s4_valid_q || !s4_error_q;' mpsn_adcseq_cal_m82.sv
conv1: read_slang -D SYNTHESIS -I . -G NumConv=1 --top mpsn_adcseq_cal_m82_miter mpsn_adcseq_pkg.sv mpsn_ram_1r1w.sv mpsn_adcseq_cal.sv mpsn_adcseq_cal_m82.sv mpsn_adcseq_cal_m82_miter.sv
conv2: read_slang -D SYNTHESIS -I . -G NumConv=2 --top mpsn_adcseq_cal_m82_miter mpsn_adcseq_pkg.sv mpsn_ram_1r1w.sv mpsn_adcseq_cal.sv mpsn_adcseq_cal_m82.sv mpsn_adcseq_cal_m82_miter.sv
prep -top mpsn_adcseq_cal_m82_miter
memory_map
opt -fast

[files]
rtl/mpsn_assert.svh
rtl/common/mpsn_ram_1r1w.sv
rtl/adcseq/mpsn_adcseq_pkg.sv
rtl/adcseq/mpsn_adcseq_cal.sv
dv/mutants/equivalence/mpsn_adcseq_cal_m82_miter.sv
