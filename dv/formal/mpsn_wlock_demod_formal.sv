// =============================================================================
// mpsn_wlock_demod_formal.sv : Kept-sample proof harness of mpsn_wlock_demod
// =============================================================================

module mpsn_wlock_demod_formal
  import mpsn_wlock_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           valid_i,
    input op_kind_e       kind_i,
    input logic           locked_i,
    input sample_t        sample_i,
    input run_t           miss_limit_i,
    input logic     [3:0] blank_i,
    input logic     [2:0] k_log2_i,
    input logic     [2:0] n_log2_i
);

  localparam int unsigned CountW = 12;

  logic started_q = 1'b0;

  // ===========================================================================
  // Environment
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Start in reset. Every operation kind may arrive, the latched exponents
  // stay within the profile limits, and a good sample is never zero, so
  // that a kept one shows in the accumulators.
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (kind_i inside {OpSample, OpMissing, OpTick, OpRead, OpWrite, OpCommand});
    assume (32'(k_log2_i) <= MaxKLog2);
    assume (32'(n_log2_i) <= MaxNLog2);
    if (kind_i == OpSample) begin
      assume (sample_i != '0);
    end
  end

  // ===========================================================================
  // Context loop
  // ===========================================================================

  chan_ctx_t    ctx_in;
  chan_ctx_t    ctx_out;
  demod_flags_t flags;
  logic         start_pending_q;
  logic         start;

  mpsn_wlock_demod u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (valid_i),
      .kind_i      (kind_i),
      .sample_i    (sample_i),
      .miss_limit_i(miss_limit_i),
      .ctx_i       (ctx_in),
      .ctx_o       (ctx_out),
      .flags_o     (flags)
  );

  // The update starts after reset and after every update end, at the next
  // operation. The mode stays LOCKING or LOCKED, picked freely. The
  // accumulators are cleared before every operation, so each kept sample
  // shows alone in the context that comes out.
  assign start = start_pending_q || flags.update_end;

  always_comb begin
    ctx_in            = ctx_out;
    ctx_in.st.mode    = locked_i ? ModeLocked : ModeLocking;
    ctx_in.st.acc_err = '0;
    ctx_in.st.acc_pwr = '0;
    if (start) begin
      ctx_in.st.phase_samples = '0;
      ctx_in.st.period        = '0;
      ctx_in.st.minus         = 1'b0;
      ctx_in.st.blank         = blank_i;
      ctx_in.st.k_log2        = k_log2_i;
      ctx_in.st.n_log2        = n_log2_i;
    end
  end

  // ===========================================================================
  // Reference counts
  // ===========================================================================

  logic     [       3:0] blank_q;
  logic     [       2:0] k_log2_q;
  logic     [       2:0] n_log2_q;
  logic                  out_valid_q;
  op_kind_e              out_kind_q;
  sample_t               out_sample_q;
  logic     [CountW-1:0] plus_q;
  logic     [CountW-1:0] minus_q;
  logic     [CountW-1:0] good_q;
  logic     [CountW-1:0] blanked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_pending_q <= 1'b1;
      blank_q         <= '0;
      k_log2_q        <= '0;
      n_log2_q        <= '0;
      out_valid_q     <= 1'b0;
      out_kind_q      <= OpTick;
      out_sample_q    <= '0;
    end else begin
      start_pending_q <= start && !valid_i;
      out_valid_q     <= valid_i;
      if (valid_i) begin
        out_kind_q   <= kind_i;
        out_sample_q <= sample_i;
      end
      if (valid_i && start) begin
        blank_q  <= blank_i;
        k_log2_q <= k_log2_i;
        n_log2_q <= n_log2_i;
      end
    end
  end

  // A kept sample shows as a nonzero power accumulator after its operation,
  // in the plus half when the error accumulator went up
  logic              kept;
  logic              kept_plus;
  logic              kept_minus;
  logic              good;
  logic [CountW-1:0] plus_total;
  logic [CountW-1:0] minus_total;
  logic [CountW-1:0] good_total;
  logic [CountW-1:0] blanked_total;
  logic [CountW-1:0] half_size;
  logic [CountW-1:0] update_size;

  assign kept          = out_valid_q && ctx_out.st.acc_pwr != '0;
  assign kept_plus     = kept && !ctx_out.st.acc_err[AccW-1];
  assign kept_minus    = kept && ctx_out.st.acc_err[AccW-1];
  assign good          = out_valid_q && out_kind_q == OpSample;

  assign plus_total    = plus_q + CountW'(kept_plus);
  assign minus_total   = minus_q + CountW'(kept_minus);
  assign good_total    = good_q + CountW'(good);
  assign blanked_total = blanked_q + CountW'(good && !kept);

  assign half_size     = CountW'(1) << (4'(k_log2_q) + 4'(n_log2_q));
  assign update_size   = (CountW'(blank_q) + (CountW'(1) << k_log2_q)) << (4'(n_log2_q) + 4'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plus_q    <= '0;
      minus_q   <= '0;
      good_q    <= '0;
      blanked_q <= '0;
    end else if (flags.update_end) begin
      plus_q    <= '0;
      minus_q   <= '0;
      good_q    <= '0;
      blanked_q <= '0;
    end else begin
      plus_q    <= plus_total;
      minus_q   <= minus_total;
      good_q    <= good_total;
      blanked_q <= blanked_total;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (started_q && rst_ni) begin
      p_plus_half : assert (!flags.update_end || plus_total == half_size);
      p_minus_half : assert (!flags.update_end || minus_total == half_size);
      p_update_length : assert (!flags.update_end || good_total == update_size);
      p_plus_bound : assert (plus_total <= half_size);
      p_minus_bound : assert (minus_total <= half_size);
      p_length_bound : assert (good_total <= update_size);
      p_kept_good : assert (!kept || good);
      p_kept_value :
      assert (!kept || (ctx_out.st.acc_pwr == AccW'(out_sample_q) && (ctx_out.st.acc_err == $signed(
          AccW'(out_sample_q)
      ) || ctx_out.st.acc_err == -$signed(
          AccW'(out_sample_q)
      ))));
      p_flags_good : assert (!out_valid_q || flags.good == good);
      p_flags_missing : assert (!out_valid_q || flags.missing == (out_kind_q == OpMissing));
    end
  end

  // Helper invariants, which make the counts inductive. Between updates the
  // counts are zero. Within one, the context holds the latched values and
  // its phase position gives the counts: p·K kept samples in each half of
  // the earlier periods, those of the open phase past the blanked ones, and
  // B blanked samples in every phase done.
  localparam int unsigned PhasesW = PeriodW + 1;

  logic                 in_update;
  logic [   CountW-1:0] position;
  logic [   CountW-1:0] phase_size;
  logic [   CountW-1:0] period_count;
  logic [   CountW-1:0] periods_kept;
  logic [   CountW-1:0] phase_kept;
  logic [   CountW-1:0] phase_blanked;
  logic [  PhasesW-1:0] phases_done;
  logic [PhasesW+4-1:0] phases_blanked;

  assign in_update      = !start;
  assign position       = CountW'(ctx_out.st.phase_samples);
  assign phase_size     = CountW'(blank_q) + (CountW'(1) << k_log2_q);
  assign period_count   = CountW'(1) << n_log2_q;
  assign periods_kept   = CountW'(ctx_out.st.period) << k_log2_q;
  assign phase_kept     = (position >= CountW'(blank_q)) ? position - CountW'(blank_q) : '0;
  assign phase_blanked  = (position >= CountW'(blank_q)) ? CountW'(blank_q) : position;
  assign phases_done    = {ctx_out.st.period, ctx_out.st.minus};
  assign phases_blanked = (PhasesW + 4)'(phases_done) * (PhasesW + 4)'(blank_q);

  always_comb begin
    if (started_q && rst_ni) begin
      l_pending_clear :
      assert (!start_pending_q ||
                                (!out_valid_q && plus_q == '0 && minus_q == '0 &&
                                 good_q == '0 && blanked_q == '0));
      l_end_valid : assert (!flags.update_end || out_valid_q);
      l_latched :
      assert (!in_update || (ctx_out.st.blank == blank_q &&
                                         ctx_out.st.k_log2 == k_log2_q &&
                                         ctx_out.st.n_log2 == n_log2_q));
      l_limits : assert (32'(k_log2_q) <= MaxKLog2 && 32'(n_log2_q) <= MaxNLog2);
      l_position : assert (!in_update || position < phase_size);
      l_period : assert (!in_update || CountW'(ctx_out.st.period) < period_count);
      l_plus :
      assert (!in_update || plus_total == (ctx_out.st.minus ?
                                                    periods_kept + (CountW'(1) << k_log2_q) :
                                                    periods_kept + phase_kept));
      l_minus :
      assert (!in_update || minus_total == (ctx_out.st.minus ?
                                                      periods_kept + phase_kept : periods_kept));
      l_good : assert (good_total == plus_total + minus_total + blanked_total);
      l_blanked : assert (!in_update || blanked_total == CountW'(phases_blanked) + phase_blanked);
    end
  end

  // Updates that end with blanked samples, a missing sample on the way and
  // more than one period, so the assumptions leave room for them
  logic missed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      missed_q <= 1'b0;
    end else if (flags.update_end) begin
      missed_q <= 1'b0;
    end else if (flags.missing) begin
      missed_q <= 1'b1;
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      v_update_end : cover (flags.update_end && blank_q != '0 && n_log2_q != '0);
      v_update_missed : cover (flags.update_end && missed_q && k_log2_q != '0);
      v_miss_limit : cover (flags.miss_limit);
    end
  end

endmodule
