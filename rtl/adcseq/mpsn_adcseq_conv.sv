// =============================================================================
// mpsn_adcseq_conv.sv : Converter controller and result register
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_adcseq_conv
  import mpsn_adcseq_pkg::*;
#(
    parameter int unsigned MuxW = 5,
    parameter int unsigned AdcW = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input cycles_t settle_i,
    input cycles_t conv_min_i,
    input cycles_t conv_max_i,
    input fail_t   fail_limit_i,
    input share_t  lock_share_i,
    input logic    restart_i,

    // Safety slot and lock queue
    input  logic safe_valid_i,
    input  job_t safe_job_i,
    output logic safe_pop_o,
    input  logic lock_valid_i,
    input  job_t lock_job_i,
    output logic lock_pop_o,

    // Converter
    output logic [MuxW-1:0] sel_o,
    output logic            start_o,
    output logic            abort_o,
    input  logic            eoc_i,
    input  logic [AdcW-1:0] data_i,

    // Result register
    output logic    res_valid_o,
    output result_t res_o,
    input  logic    res_pop_i,

    // Events and status
    output logic timeout_o,
    output logic spurious_o,
    output logic failed_enter_o,
    output logic failed_o,
    output logic busy_o
);

  localparam int unsigned CountW = $clog2(MaxAvg);

  typedef logic [CountW-1:0] count_t;

  typedef enum logic [1:0] {
    JobIdle   = 2'd0,
    JobSettle = 2'd1,
    JobConv   = 2'd2,
    JobDone   = 2'd3
  } job_state_e;

  // ===========================================================================
  // Registered state
  // ===========================================================================

  job_state_e            state_q;
  job_state_e            state_d;
  who_t                  who_q;
  src_t                  src_q;
  avg_t                  avg_q;
  logic       [MuxW-1:0] sel_q;
  cycles_t               timer_q;
  cycles_t               timer_d;
  count_t                count_q;
  count_t                count_d;
  sum_t                  sum_q;
  sum_t                  sum_d;
  logic                  error_q;
  logic                  error_d;
  logic                  start_q;
  logic                  start_d;
  logic                  abort_q;
  logic                  quiet_q;
  cycles_t               quiet_count_q;
  fail_t                 fail_count_q;
  logic                  failed_q;
  share_t                share_count_q;
  logic                  res_valid_q;
  result_t               res_q;

  // ===========================================================================
  // Conversion window
  // ===========================================================================

  // timer_q is the d of the conversion in progress, zero in its start cycle.
  // An end in the start cycle itself is taken as early.
  logic                  converting;
  logic                  good_end;
  logic                  early_end;
  logic                  timed_out;
  logic                  stray_end;
  logic                  quiet_end;
  logic                  failure;
  logic                  last_conv;

  assign converting = state_q == JobConv;
  assign good_end   = converting && eoc_i && (timer_q >= conv_min_i);
  assign early_end  = converting && eoc_i && (timer_q < conv_min_i);
  assign timed_out  = converting && !eoc_i && (timer_q >= conv_max_i);
  assign stray_end  = eoc_i && !converting;
  assign quiet_end  = stray_end && quiet_q;
  assign failure    = early_end || timed_out || quiet_end;
  assign last_conv  = count_q == count_t'((1 << avg_q) - 1);

  // ===========================================================================
  // Job choice
  // ===========================================================================

  // Takes depend on registered state and the offered valids only, so the lock
  // intake can use lock_pop_o in its decision cycle
  logic res_free;
  logic idle;
  logic pick;
  logic drain;
  logic take;
  logic lock_first;
  job_t job_in;
  logic sel_change;
  logic restart;

  assign res_free   = !res_valid_q;
  assign idle       = state_q == JobIdle;
  assign pick       = idle && !failed_q && !quiet_q && !abort_q && (safe_valid_i || lock_valid_i);
  assign drain      = idle && failed_q && res_free && (safe_valid_i || lock_valid_i);
  assign take       = pick || drain;
  assign job_in     = lock_first ? lock_job_i : safe_job_i;
  assign sel_change = job_in.mux[MuxW-1:0] != sel_q;
  assign restart    = restart_i && failed_q;

  // Safety first, unless the lock share is not yet used up
  logic share_used;

  assign share_used = share_count_q >= lock_share_i;
  assign lock_first = lock_valid_i && !(safe_valid_i && (failed_q || share_used));

  assign safe_pop_o = take && !lock_first;
  assign lock_pop_o = take && lock_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_count_q <= '0;
    end else if (safe_pop_o) begin
      share_count_q <= '0;
    end else if (lock_pop_o && (share_count_q != '1)) begin
      share_count_q <= share_count_q + 1'b1;
    end
  end

  // ===========================================================================
  // Job sequence
  // ===========================================================================

  logic finish;
  logic finish_error;
  logic res_write;
  sum_t total;

  assign finish       = (good_end && last_conv) || early_end || timed_out || (state_q == JobDone);
  assign finish_error = early_end || timed_out || ((state_q == JobDone) && error_q);
  assign res_write    = (finish && res_free) || drain;
  assign total        = sum_q + (converting ? sum_t'(data_i) : sum_t'(0));

  always_comb begin
    state_d = state_q;
    timer_d = timer_q;
    count_d = count_q;
    sum_d   = sum_q;
    error_d = error_q;
    start_d = 1'b0;

    case (state_q)
      JobIdle: begin
        if (pick) begin
          count_d = '0;
          sum_d   = sum_t'((1 << job_in.avg) >> 1);
          if (sel_change && (settle_i != '0)) begin
            state_d = JobSettle;
            timer_d = cycles_t'(1);
          end else begin
            state_d = JobConv;
            timer_d = '0;
            start_d = 1'b1;
          end
        end
      end

      JobSettle: begin
        if (timer_q >= settle_i) begin
          state_d = JobConv;
          timer_d = '0;
          start_d = 1'b1;
        end else begin
          timer_d = timer_q + 1'b1;
        end
      end

      JobConv: begin
        if (finish) begin
          state_d = res_free ? JobIdle : JobDone;
          sum_d   = total;
          error_d = finish_error;
        end else if (good_end) begin
          timer_d = '0;
          count_d = count_q + 1'b1;
          sum_d   = total;
          start_d = 1'b1;
        end else begin
          timer_d = timer_q + 1'b1;
        end
      end

      JobDone: begin
        if (res_free) begin
          state_d = JobIdle;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= JobIdle;
      who_q   <= '0;
      src_q   <= '0;
      avg_q   <= '0;
      sel_q   <= '0;
      timer_q <= '0;
      count_q <= '0;
      sum_q   <= '0;
      error_q <= 1'b0;
      start_q <= 1'b0;
      abort_q <= 1'b0;
    end else begin
      state_q <= state_d;
      timer_q <= timer_d;
      count_q <= count_d;
      sum_q   <= sum_d;
      error_q <= error_d;
      start_q <= start_d;
      abort_q <= timed_out;
      if (pick) begin
        who_q <= job_in.who;
        src_q <= job_in.src;
        avg_q <= job_in.avg;
        sel_q <= job_in.mux[MuxW-1:0];
      end
    end
  end

  assign sel_o   = sel_q;
  assign start_o = start_q;
  assign abort_o = abort_q;

  // ===========================================================================
  // Quiet period
  // ===========================================================================

  // The count holds the quiet cycles so far, this one included. A period
  // starts in the cycle after its abort, early end, stray end or restart,
  // so the abort cycle itself is not quiet and an end in it counts only as
  // SPURIOUS.
  logic quiet_start;

  assign quiet_start = abort_q || early_end || quiet_end || restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q       <= 1'b1;
      quiet_count_q <= cycles_t'(1);
    end else if (quiet_start) begin
      quiet_q       <= 1'b1;
      quiet_count_q <= cycles_t'(1);
    end else if (quiet_q) begin
      if (quiet_count_q >= conv_max_i) begin
        quiet_q <= 1'b0;
      end else begin
        quiet_count_q <= quiet_count_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Failure count
  // ===========================================================================

  // A restart wins over an end of conversion in its own cycle
  logic [FailW:0] fail_next;
  logic           failed_enter;

  assign fail_next    = {1'b0, fail_count_q} + 1'b1;
  assign failed_enter = failure && !failed_q && !restart && (fail_next >= {1'b0, fail_limit_i});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_count_q <= '0;
      failed_q     <= 1'b0;
    end else if (restart) begin
      fail_count_q <= '0;
      failed_q     <= 1'b0;
    end else if (good_end) begin
      fail_count_q <= '0;
    end else if (failure) begin
      if (fail_count_q != '1) begin
        fail_count_q <= fail_next[FailW-1:0];
      end
      if (failed_enter) begin
        failed_q <= 1'b1;
      end
    end
  end

  assign failed_o = failed_q;

  // ===========================================================================
  // Result register
  // ===========================================================================

  result_t res_d;

  always_comb begin
    if (drain) begin
      res_d.who   = job_in.who;
      res_d.src   = job_in.src;
      res_d.error = 1'b1;
      res_d.mean  = '0;
    end else begin
      res_d.who   = who_q;
      res_d.src   = src_q;
      res_d.error = finish_error;
      res_d.mean  = finish_error ? '0 : sample_t'(total >> avg_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
      res_q       <= '0;
    end else if (res_write) begin
      res_valid_q <= 1'b1;
      res_q       <= res_d;
    end else if (res_pop_i) begin
      res_valid_q <= 1'b0;
    end
  end

  assign res_valid_o = res_valid_q;
  assign res_o       = res_q;
  assign busy_o      = (state_q != JobIdle) || res_valid_q;

  // ===========================================================================
  // Events
  // ===========================================================================

  logic timeout_q;
  logic spurious_q;
  logic failed_enter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_q      <= 1'b0;
      spurious_q     <= 1'b0;
      failed_enter_q <= 1'b0;
    end else begin
      timeout_q      <= timed_out;
      spurious_q     <= early_end || stray_end;
      failed_enter_q <= failed_enter;
    end
  end

  assign timeout_o      = timeout_q;
  assign spurious_o     = spurious_q;
  assign failed_enter_o = failed_enter_q;

  // Only the select bits below MuxW reach the converter
  logic unused_mux;
  assign unused_mux = ^job_in.mux;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_INIT(c_mux_width, (MuxW >= 1) && (MuxW <= MaxMuxW))
  `MPSN_ASSERT_INIT(c_adc_width, (AdcW >= 10) && (AdcW <= SampleW))

  `MPSN_ASSERT_KNOWN(a_inputs_known, {safe_valid_i, lock_valid_i, eoc_i, restart_i, res_pop_i},
                     clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_outputs_known, {safe_pop_o, lock_pop_o, start_o, abort_o, res_valid_o,
                                       sel_o, busy_o, failed_o}, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_data_known, (converting && eoc_i) ? data_i : '0, clk_i, rst_ni)

  // Register block contract
  `MPSN_ASSERT(a_window_order,
               (conv_min_i >= cycles_t'(MinConvTime)) && (conv_min_i <= conv_max_i), clk_i, rst_ni)
  `MPSN_ASSERT(a_fail_limit, fail_limit_i != '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_restart_pulse, restart_i |=> !restart_i, clk_i, rst_ni)
  `MPSN_ASSERT(a_config_held, state_q inside {JobSettle, JobConv} |-> $stable
                              ({settle_i, conv_min_i, conv_max_i}), clk_i, rst_ni)
  `MPSN_ASSERT(a_mux_range, take |-> 32'(job_in.mux) < (1 << MuxW), clk_i, rst_ni)

  // Slot and queue handshakes
  `MPSN_ASSERT(a_one_take, !(safe_pop_o && lock_pop_o), clk_i, rst_ni)
  `MPSN_ASSERT(a_safe_pop_valid, safe_pop_o |-> safe_valid_i, clk_i, rst_ni)
  `MPSN_ASSERT(a_lock_pop_valid, lock_pop_o |-> lock_valid_i, clk_i, rst_ni)
  `MPSN_ASSERT(a_safe_first_failed, failed_o && safe_valid_i |-> !lock_pop_o, clk_i, rst_ni)

  // One conversion at a time, none while quiet or FAILED
  `MPSN_ASSERT(a_start_alone, start_o |-> converting && (timer_q == '0) && !quiet_q && !failed_q,
               clk_i, rst_ni)
  `MPSN_ASSERT(a_quiet_no_job, quiet_q |-> state_q inside {JobIdle, JobDone}, clk_i, rst_ni)
  `MPSN_ASSERT(a_failed_no_job, failed_q |-> state_q inside {JobIdle, JobDone}, clk_i, rst_ni)
  `MPSN_ASSERT(a_timer_window, converting |-> timer_q <= conv_max_i, clk_i, rst_ni)
  `MPSN_ASSERT(a_abort_after_max, abort_o |-> !start_o && (state_q != JobConv), clk_i, rst_ni)

  // The select moves only when a job is picked
  `MPSN_ASSERT(a_sel_at_pick, !pick |=> $stable(sel_o), clk_i, rst_ni)

  // Result register
  `MPSN_ASSERT(a_pop_full, res_pop_i |-> res_valid_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_result_held, res_valid_o && !res_pop_i |=> res_valid_o && $stable(res_o), clk_i,
               rst_ni)
  `MPSN_ASSERT(a_error_zero, res_valid_o && res_o.error |-> res_o.mean == '0, clk_i, rst_ni)

  `MPSN_COVER(v_done_wait, state_q == JobDone, clk_i, rst_ni)
  `MPSN_COVER(v_drain, drain, clk_i, rst_ni)

endmodule
