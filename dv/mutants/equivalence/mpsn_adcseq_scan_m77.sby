# =============================================================================
# mpsn_adcseq_scan_m77.sby : Equivalence proof of mutant row M77
# =============================================================================

[tasks]
classes
outputs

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
exec -expect-return 0 -- sed -e 's/^\( *walk_q *<= walk_q\) + \(ScanIdxW.(1);\)$/\1 - \2/' -e 's/^module mpsn_adcseq_scan$/module mpsn_adcseq_scan_m77/' mpsn_adcseq_scan.sv > mpsn_adcseq_scan_m77.sv
exec -expect-return 0 -expect-stdout ^1$ -- grep -c -F "walk_q        <= walk_q - ScanIdxW'(1);" mpsn_adcseq_scan_m77.sv
classes: read_slang -D SYNTHESIS -I . -G ClassProof=1 --top mpsn_adcseq_scan_m77_miter mpsn_adcseq_pkg.sv mpsn_fifo.sv mpsn_adcseq_scan.sv mpsn_adcseq_scan_m77.sv mpsn_adcseq_scan_m77_miter.sv
outputs: read_slang -D SYNTHESIS -I . --top mpsn_adcseq_scan_m77_miter mpsn_adcseq_pkg.sv mpsn_fifo.sv mpsn_adcseq_scan.sv mpsn_adcseq_scan_m77.sv mpsn_adcseq_scan_m77_miter.sv
prep -top mpsn_adcseq_scan_m77_miter
memory_map
opt -fast

[files]
rtl/mpsn_assert.svh
rtl/common/mpsn_fifo.sv
rtl/adcseq/mpsn_adcseq_pkg.sv
rtl/adcseq/mpsn_adcseq_scan.sv
dv/mutants/equivalence/mpsn_adcseq_scan_m77_miter.sv
