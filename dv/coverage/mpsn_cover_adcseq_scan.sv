// =============================================================================
// mpsn_cover_adcseq_scan.sv : Cover points of the converter sequencer scan
// =============================================================================

module mpsn_cover_adcseq_scan
  import mpsn_adcseq_pkg::*;
#(
    parameter int unsigned NumConv = 4
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    // Pass control
    input logic                                   running,
    input logic                                   want_start,
    input logic                                   start,
    input logic                                   current,
    input logic                                   pass_end,
    input logic                                   pass_live,
    input logic                                   overrun,
    input logic                                   late,
    input scan_len_t                              length,
    // Dispatch
    input logic      [NumConv-1:0]                slot_free,
    input logic      [NumConv-1:0]                conv_has,
    input logic      [NumConv-1:0]                load,
    input logic      [NumConv-1:0][ScanDepth-1:0] conv_first,
    input logic                                   error_laser,
    input logic                                   error_parity,
    input logic                                   error_disabled,
    input logic                                   error_absent
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  function automatic scan_idx_t index_of(logic [ScanDepth-1:0] bits);
    scan_idx_t index;
    index = '0;
    for (int i = 0; i < ScanDepth; i++) begin
      index = index | (bits[i] ? ScanIdxW'(i) : '0);
    end
    return index;
  endfunction

  // ===========================================================================
  // Passes
  // ===========================================================================

  logic held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= want_start && !current;
    end
  end

  c_adcseq_scan_pass_start :
  cover property (start);
  c_adcseq_scan_pass_end :
  cover property (pass_end);
  c_adcseq_scan_overrun :
  cover property (overrun);
  c_adcseq_scan_late_start :
  cover property (start && late);
  c_adcseq_scan_stop_mid_pass :
  cover property (!running && pass_live);
  c_adcseq_scan_length_zero :
  cover property (start && length == '0);
  c_adcseq_scan_length_full :
  cover property (start && length == ScanLenW'(ScanDepth));
  c_adcseq_scan_start_after_sweep :
  cover property (start && held_q);

  // ===========================================================================
  // Error entries
  // ===========================================================================

  c_adcseq_scan_error_laser :
  cover property (error_laser);
  c_adcseq_scan_error_parity :
  cover property (error_parity);
  c_adcseq_scan_error_disabled :
  cover property (error_disabled);
  c_adcseq_scan_error_absent :
  cover property (error_absent);

  // ===========================================================================
  // Dispatch past a full slot
  // ===========================================================================

  // A converter takes an entry that lies after an entry still waiting for
  // another converter's full slot
  logic passed_full;

  always_comb begin
    passed_full = 1'b0;
    for (int k = 0; k < NumConv; k++) begin
      for (int j = 0; j < NumConv; j++) begin
        if (j != k && load[k] && conv_has[j] && !slot_free[j] && index_of(
                conv_first[j]
            ) < index_of(
                conv_first[k]
            )) begin
          passed_full = 1'b1;
        end
      end
    end
  end

  c_adcseq_scan_dispatch_past_full :
  cover property (passed_full);

endmodule

bind mpsn_adcseq_scan mpsn_cover_adcseq_scan #(
    .NumConv(NumConv)
) u_cover_adcseq_scan (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .running       (running),
    .want_start    (want_start),
    .start         (start),
    .current       (current),
    .pass_end      (pass_end),
    .pass_live     (todo_q != '0),
    .overrun       (overrun),
    .late          (late_q),
    .length        (length_i),
    .slot_free     (slot_free),
    .conv_has      (conv_has),
    .load          (load),
    .conv_first    (conv_first),
    .error_laser   (err_push && (error_verdict == ClassLaser)),
    .error_parity  (err_push && (error_verdict == ClassParity)),
    .error_disabled(err_push && (error_verdict == ClassDisabled)),
    .error_absent  (err_push && (error_verdict == ClassAbsent))
);
