// =============================================================================
// mpsn_cover_adcseq_lock.sv : Cover points of the sequencer lock intake
// =============================================================================

module mpsn_cover_adcseq_lock (
    input logic clk_i,
    input logic rst_ni,
    input logic req_valid,
    input logic req_ready,
    input logic held,
    input logic move_on,
    input logic run,
    input logic in_range,
    input logic parity_ok,
    input logic enabled,
    input logic conv_ok,
    input logic queued,
    input logic taken,
    input logic want_error,
    input logic want_queue
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic transfer;
  logic transfer_q;
  logic started_q;
  logic refuse;
  logic decided;

  assign transfer = req_valid && req_ready;
  assign decided  = held && move_on;
  assign refuse   = !run || !in_range || !parity_ok || !enabled || !conv_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transfer_q <= 1'b0;
      started_q  <= 1'b0;
    end else begin
      transfer_q <= transfer;
      started_q  <= 1'b1;
    end
  end

  // Refusal reasons, each the first check that fails
  c_adcseq_lock_refuse_run :
  cover property (decided && !run);
  c_adcseq_lock_refuse_channel :
  cover property (decided && run && !in_range);
  c_adcseq_lock_refuse_parity :
  cover property (decided && run && in_range && !parity_ok);
  c_adcseq_lock_refuse_disabled :
  cover property (decided && run && in_range && parity_ok && !enabled);
  c_adcseq_lock_refuse_conv :
  cover property (decided && run && in_range && parity_ok && enabled && !conv_ok);

  // Replacement, and a request of a queued channel whose job leaves in that cycle
  c_adcseq_lock_replace :
  cover property (decided && !refuse && queued && !taken);
  c_adcseq_lock_replace_meets_pop :
  cover property (decided && !refuse && queued && taken);

  // Ready held low by a full queue
  c_adcseq_lock_queue_full_hold :
  cover property (held && want_queue && !move_on);
  c_adcseq_lock_error_full_hold :
  cover property (held && want_error && !move_on);

  // Transfers
  c_adcseq_lock_first_cycle :
  cover property (transfer && !started_q);
  c_adcseq_lock_back_to_back :
  cover property (transfer && transfer_q);

endmodule

bind mpsn_adcseq_lock mpsn_cover_adcseq_lock u_cover_adcseq_lock (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_valid (req_valid_i),
    .req_ready (req_ready_o),
    .held      (req_valid_q),
    .move_on   (move_on),
    .run       (run_i),
    .in_range  (in_range),
    .parity_ok (parity_ok),
    .enabled   (route.enable),
    .conv_ok   (conv_ok),
    .queued    (queued),
    .taken     (taken),
    .want_error(want_error),
    .want_queue(want_queue)
);
