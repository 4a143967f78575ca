// =============================================================================
// mpsn_cover_adcseq_conv.sv : Cover points of the converter controller
// =============================================================================

module mpsn_cover_adcseq_conv
  import mpsn_adcseq_pkg::*;
#(
    parameter int unsigned MuxW = 5
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               safe_valid,
    input logic               safe_pop,
    input logic               lock_valid,
    input logic               lock_pop,
    input cycles_t            settle,
    input logic    [MuxW-1:0] sel,
    input logic               start,
    input logic               abort,
    input logic               timeout,
    input logic               res_valid,
    input logic               failed,
    input logic               failed_enter,
    input logic               restart,
    input logic               idle,
    input logic               quiet,
    input logic               drain,
    input logic               finish,
    input logic               good_end,
    input logic               early_end,
    input logic               stray_end,
    input logic               last_conv,
    input avg_t               avg
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // A picked job before its first start, and a select move since then
  logic            first_q;
  logic            moved_q;
  logic [MuxW-1:0] sel_q;
  logic            job_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b0;
      moved_q <= 1'b0;
      sel_q   <= '0;
    end else begin
      sel_q <= sel;
      if (start) begin
        first_q <= 1'b0;
        moved_q <= 1'b0;
      end else begin
        if ((safe_pop || lock_pop) && !failed) begin
          first_q <= 1'b1;
        end
        if (sel != sel_q) begin
          moved_q <= 1'b1;
        end
      end
    end
  end

  assign job_done = good_end && last_conv;

  // ===========================================================================
  // Cover points
  // ===========================================================================

  // Job choice
  c_adcseq_conv_take_safety :
  cover property (safe_pop);
  c_adcseq_conv_take_lock :
  cover property (lock_pop);
  c_adcseq_conv_safety_over_lock :
  cover property (safe_pop && lock_valid && !failed);
  c_adcseq_conv_lock_over_safety :
  cover property (lock_pop && safe_valid);

  // Settling
  c_adcseq_conv_settled_start :
  cover property (start && moved_q && settle != '0);
  c_adcseq_conv_unsettled_start :
  cover property (start && first_q && !moved_q);

  // Averaging counts of good jobs
  c_adcseq_conv_average_1 :
  cover property (job_done && avg == avg_t'(0));
  c_adcseq_conv_average_2 :
  cover property (job_done && avg == avg_t'(1));
  c_adcseq_conv_average_4 :
  cover property (job_done && avg == avg_t'(2));
  c_adcseq_conv_average_8 :
  cover property (job_done && avg == avg_t'(3));

  // Failures and stray ends
  c_adcseq_conv_early_end :
  cover property (early_end);
  c_adcseq_conv_timeout_abort :
  cover property (abort && timeout);
  c_adcseq_conv_stray_idle :
  cover property (stray_end && idle && !quiet);
  c_adcseq_conv_stray_quiet :
  cover property (stray_end && quiet);

  // FAILED, drains and restart
  c_adcseq_conv_failed_enter :
  cover property (failed_enter);
  c_adcseq_conv_drain :
  cover property (drain);
  c_adcseq_conv_restart :
  cover property (restart);

  // A job end held back by a full result register
  c_adcseq_conv_end_waits :
  cover property (finish && res_valid);

endmodule

bind mpsn_adcseq_conv mpsn_cover_adcseq_conv #(
    .MuxW(MuxW)
) u_cover_adcseq_conv (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .safe_valid  (safe_valid_i),
    .safe_pop    (safe_pop_o),
    .lock_valid  (lock_valid_i),
    .lock_pop    (lock_pop_o),
    .settle      (settle_i),
    .sel         (sel_o),
    .start       (start_o),
    .abort       (abort_o),
    .timeout     (timeout_o),
    .res_valid   (res_valid_o),
    .failed      (failed_o),
    .failed_enter(failed_enter_o),
    .restart     (restart),
    .idle        (idle),
    .quiet       (quiet_q),
    .drain       (drain),
    .finish      (finish),
    .good_end    (good_end),
    .early_end   (early_end),
    .stray_end   (stray_end),
    .last_conv   (last_conv),
    .avg         (avg_q)
);
