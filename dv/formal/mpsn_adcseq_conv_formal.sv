// =============================================================================
// mpsn_adcseq_conv_formal.sv : Converter controller proof harness
// =============================================================================

module mpsn_adcseq_conv_formal
  import mpsn_adcseq_pkg::*;
#(
    parameter int unsigned MuxW      = 1,
    parameter int unsigned AdcW      = 10,
    parameter int unsigned MaxWindow = 4,
    parameter int unsigned MaxSettle = 2,
    parameter int unsigned MaxFail   = 3,
    parameter int unsigned MaxShare  = 3,
    parameter int unsigned PopWithin = 0,
    parameter int unsigned WaitBound = 0
) (
    input logic               clk_i,
    input logic               rst_ni,
    input cycles_t            settle_i,
    input cycles_t            conv_min_i,
    input cycles_t            conv_max_i,
    input fail_t              fail_limit_i,
    input share_t             lock_share_i,
    input logic               restart_i,
    input logic               safe_valid_i,
    input job_t               safe_job_i,
    input logic               lock_valid_i,
    input job_t               lock_job_i,
    input logic               eoc_i,
    input logic    [AdcW-1:0] data_i,
    input logic               res_pop_i
);

  logic               safe_pop;
  logic               lock_pop;
  logic    [MuxW-1:0] sel;
  logic               start;
  logic               abort;
  logic               res_valid;
  result_t            res;
  logic               timeout;
  logic               spurious;
  logic               failed_enter;
  logic               failed;
  logic               busy;

  mpsn_adcseq_conv #(
      .MuxW(MuxW),
      .AdcW(AdcW)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .settle_i      (settle_i),
      .conv_min_i    (conv_min_i),
      .conv_max_i    (conv_max_i),
      .fail_limit_i  (fail_limit_i),
      .lock_share_i  (lock_share_i),
      .restart_i     (restart_i),
      .safe_valid_i  (safe_valid_i),
      .safe_job_i    (safe_job_i),
      .safe_pop_o    (safe_pop),
      .lock_valid_i  (lock_valid_i),
      .lock_job_i    (lock_job_i),
      .lock_pop_o    (lock_pop),
      .sel_o         (sel),
      .start_o       (start),
      .abort_o       (abort),
      .eoc_i         (eoc_i),
      .data_i        (data_i),
      .res_valid_o   (res_valid),
      .res_o         (res),
      .res_pop_i     (res_pop_i),
      .timeout_o     (timeout),
      .spurious_o    (spurious),
      .failed_enter_o(failed_enter),
      .failed_o      (failed),
      .busy_o        (busy)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The configuration is held from the first cycle on, with small windows so
  // that the counters stay short. A slot holds its job until it is taken, a
  // lock queue head stays offered until taken (its tag may change), the
  // pipeline pops only a full register and a restart is a single pulse.
  logic    started_q = 1'b0;
  cycles_t settle_q;
  cycles_t conv_min_q;
  cycles_t conv_max_q;
  fail_t   fail_limit_q;
  share_t  lock_share_q;
  logic    restart_q;
  logic    safe_held_q;
  job_t    safe_job_q;
  logic    lock_held_q;

  always_ff @(posedge clk_i) begin
    started_q    <= 1'b1;
    settle_q     <= settle_i;
    conv_min_q   <= conv_min_i;
    conv_max_q   <= conv_max_i;
    fail_limit_q <= fail_limit_i;
    lock_share_q <= lock_share_i;
    restart_q    <= restart_i && rst_ni;
    safe_held_q  <= rst_ni && safe_valid_i && !safe_pop;
    safe_job_q   <= safe_job_i;
    lock_held_q  <= rst_ni && lock_valid_i && !lock_pop;
  end

  // Cycles the result register has been full without a pop, for the wait
  // bound, where the pipeline takes it within PopWithin cycles
  logic [1:0] full_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_age_q <= '0;
    end else if (!res_valid || res_pop_i) begin
      full_age_q <= '0;
    end else if (full_age_q != '1) begin
      full_age_q <= full_age_q + 1'b1;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (settle_i == settle_q);
      assume (conv_min_i == conv_min_q);
      assume (conv_max_i == conv_max_q);
      assume (fail_limit_i == fail_limit_q);
      assume (lock_share_i == lock_share_q);
    end
    assume (32'(settle_i) <= MaxSettle);
    assume (conv_min_i >= cycles_t'(1));
    assume (conv_min_i <= conv_max_i);
    assume (32'(conv_max_i) <= MaxWindow);
    assume (fail_limit_i >= fail_t'(1));
    assume (32'(fail_limit_i) <= MaxFail);
    assume (32'(lock_share_i) <= MaxShare);
    assume (!(restart_i && restart_q));
    if (res_pop_i) begin
      assume (res_valid);
    end
    if (PopWithin != 0 && res_valid && 32'(full_age_q) + 1 >= PopWithin) begin
      assume (res_pop_i);
    end
    if (safe_held_q) begin
      assume (safe_valid_i && (safe_job_i == safe_job_q));
    end
    if (lock_held_q) begin
      assume (lock_valid_i);
    end
    assume (32'(safe_job_i.mux) < (1 << MuxW));
    assume (32'(lock_job_i.mux) < (1 << MuxW));
  end

  // ===========================================================================
  // Reference conversion, quiet period and FAILED
  // ===========================================================================

  // Kept from the ports alone: a conversion is in progress from its start
  // cycle until an end of conversion or cycle s + w_max, and the abort is due
  // in the cycle after that.
  logic    ref_conv_q;
  cycles_t ref_age_q;
  logic    ref_abort_q;
  logic    ref_quiet_q;
  cycles_t ref_quiet_age_q;
  logic    ref_failed_q;
  fail_t   ref_fails_q;
  logic    in_flight;
  cycles_t age;
  logic    ref_good;
  logic    ref_early;
  logic    ref_timeout;
  logic    ref_stray;
  logic    ref_failure;
  logic    ref_restart;
  logic    ref_quiet_cause;

  assign in_flight       = ref_conv_q || start;
  assign age             = start ? '0 : ref_age_q;
  assign ref_good        = in_flight && eoc_i && (age >= conv_min_i);
  assign ref_early       = in_flight && eoc_i && (age < conv_min_i);
  assign ref_timeout     = in_flight && !eoc_i && (age >= conv_max_i);
  assign ref_stray       = eoc_i && !in_flight;
  assign ref_failure     = ref_early || ref_timeout || (ref_stray && ref_quiet_q);
  assign ref_restart     = restart_i && ref_failed_q;
  assign ref_quiet_cause = ref_abort_q || ref_early || (ref_stray && ref_quiet_q) || ref_restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_conv_q      <= 1'b0;
      ref_age_q       <= '0;
      ref_abort_q     <= 1'b0;
      ref_quiet_q     <= 1'b1;
      ref_quiet_age_q <= cycles_t'(1);
      ref_failed_q    <= 1'b0;
      ref_fails_q     <= '0;
    end else begin
      ref_conv_q  <= in_flight && !eoc_i && !ref_timeout;
      ref_age_q   <= age + 1'b1;
      ref_abort_q <= ref_timeout;

      if (ref_quiet_cause) begin
        ref_quiet_q     <= 1'b1;
        ref_quiet_age_q <= cycles_t'(1);
      end else if (ref_quiet_q && (ref_quiet_age_q >= conv_max_i)) begin
        ref_quiet_q <= 1'b0;
      end else if (ref_quiet_q) begin
        ref_quiet_age_q <= ref_quiet_age_q + 1'b1;
      end

      if (ref_restart) begin
        ref_fails_q  <= '0;
        ref_failed_q <= 1'b0;
      end else if (ref_good) begin
        ref_fails_q <= '0;
      end else if (ref_failure) begin
        ref_fails_q  <= (ref_fails_q < fail_limit_i) ? ref_fails_q + 1'b1 : ref_fails_q;
        ref_failed_q <= ref_failed_q || (ref_fails_q + 1'b1 >= fail_limit_i);
      end
    end
  end

  // ===========================================================================
  // Result accounting
  // ===========================================================================

  // Jobs taken and not yet loaded into the result register, and the client
  // of the oldest of them
  logic          take;
  logic          load;
  logic    [1:0] owed_q;
  who_t          owed_who_q;
  src_t          owed_src_q;
  logic          res_valid_q;
  logic          res_pop_q;
  result_t       res_q;
  job_t          taken;

  assign take  = safe_pop || lock_pop;
  assign taken = safe_pop ? safe_job_i : lock_job_i;
  assign load  = res_valid && (!res_valid_q || res_pop_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q      <= '0;
      owed_who_q  <= '0;
      owed_src_q  <= '0;
      res_valid_q <= 1'b0;
      res_pop_q   <= 1'b0;
      res_q       <= '0;
    end else begin
      owed_q      <= owed_q + 2'(take) - 2'(load);
      res_valid_q <= res_valid;
      res_pop_q   <= res_pop_i;
      res_q       <= res;
      if (take) begin
        owed_who_q <= taken.who;
        owed_src_q <= taken.src;
      end
    end
  end

  // ===========================================================================
  // Safety wait
  // ===========================================================================

  // Lock jobs taken and cycles passed since the waiting safety job was first
  // offered
  logic [2:0] passed_q;
  logic [9:0] waited_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q        <= '0;
      waited_cycles_q <= '0;
    end else if (!safe_valid_i || safe_pop) begin
      passed_q        <= '0;
      waited_cycles_q <= '0;
    end else begin
      if (lock_pop && (passed_q != '1)) begin
        passed_q <= passed_q + 1'b1;
      end
      if (waited_cycles_q != '1) begin
        waited_cycles_q <= waited_cycles_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (started_q && rst_ni) begin
      // One conversion in flight, none in quiet or at FAILED
      p_one_conversion : assert (!start || !ref_conv_q);
      p_start_quiet : assert (!start || !ref_quiet_q);
      p_start_failed : assert (!start || !ref_failed_q);
      p_abort : assert (abort == ref_abort_q);
      p_failed : assert (failed == ref_failed_q);

      // No result overwritten, and each taken job loaded once, with its client
      p_result_held : assert (!(res_valid_q && !res_pop_q) || (res_valid && res == res_q));
      p_owed : assert (owed_q <= 2'd1);
      p_load_owed : assert (!load || owed_q == 2'd1);
      p_load_client : assert (!load || (res.who == owed_who_q && res.src == owed_src_q));
      p_error_zero : assert (!(res_valid && res.error) || res.mean == '0);

      // Safety wait bound
      p_one_take : assert (!(safe_pop && lock_pop));
      p_share_bound : assert (!(lock_pop && safe_valid_i) || (32'(passed_q) < 32'(lock_share_i)));
      p_failed_safety : assert (!(lock_pop && safe_valid_i) || !ref_failed_q);
      if (WaitBound != 0) begin
        p_wait_bound : assert (32'(waited_cycles_q) < WaitBound);
      end
    end
  end

  // A settled start, a timeout, a drain, a restart, a safety job taken after
  // the whole lock share and a result that waited for the register
  logic            waited_q;
  logic            moved_q;
  logic [MuxW-1:0] sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= 1'b0;
      moved_q  <= 1'b0;
      sel_q    <= '0;
    end else begin
      sel_q <= sel;
      if (res_valid && busy && !res_pop_i && !ref_conv_q) begin
        waited_q <= 1'b1;
      end
      if (start) begin
        moved_q <= 1'b0;
      end else if (sel != sel_q) begin
        moved_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      v_settled_start : cover (start && moved_q && settle_i == cycles_t'(2));
      v_abort : cover (abort);
      v_drain : cover (take && ref_failed_q);
      v_restart : cover (ref_restart);
      v_share_used :
      cover (safe_pop && lock_valid_i && lock_share_i == share_t'(2) && passed_q == 3'd2);
      v_result_waited : cover (load && waited_q && !res.error);
    end
  end

endmodule
