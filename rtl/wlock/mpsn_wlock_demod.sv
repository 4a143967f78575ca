// =============================================================================
// mpsn_wlock_demod.sv : Dither demodulator, engine stage S2
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_wlock_demod
  import mpsn_wlock_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         valid_i,
    input  op_kind_e     kind_i,
    input  sample_t      sample_i,
    input  run_t         miss_limit_i,
    input  chan_ctx_t    ctx_i,
    output chan_ctx_t    ctx_o,
    output demod_flags_t flags_o
);

  // Wide enough for B + K - 1 and N - 1 with any latched exponent
  localparam int unsigned CountW = 8;

  // ===========================================================================
  // Phase position
  // ===========================================================================

  logic              sampling;
  logic              dithered;
  logic [CountW-1:0] phase_last;
  logic [CountW-1:0] period_last;
  logic              kept;
  logic              phase_done;
  logic              update_done;

  assign sampling    = is_sampling(ctx_i.st.mode);
  assign dithered    = ctx_i.st.mode inside {ModeLocking, ModeLocked};

  assign phase_last  = CountW'(ctx_i.st.blank) + (CountW'(1) << ctx_i.st.k_log2) - CountW'(1);
  assign period_last = (CountW'(1) << ctx_i.st.n_log2) - CountW'(1);

  assign kept        = CountW'(ctx_i.st.phase_samples) >= CountW'(ctx_i.st.blank);
  assign phase_done  = CountW'(ctx_i.st.phase_samples) == phase_last;
  assign update_done = CountW'(ctx_i.st.period) == period_last;

  // ===========================================================================
  // Accumulation
  // ===========================================================================

  logic signed [AccW-1:0] sample_term;
  logic        [AccW-1:0] pwr_sum;
  logic signed [AccW-1:0] err_sum;

  assign sample_term = $signed(AccW'(sample_i));
  assign pwr_sum = ctx_i.st.acc_pwr + AccW'(sample_i);
  assign err_sum = ctx_i.st.minus ? ctx_i.st.acc_err - sample_term : ctx_i.st.acc_err + sample_term;

  // ===========================================================================
  // Miss counts
  // ===========================================================================

  total_t misses_next;
  run_t   miss_run_next;

  assign misses_next   = (ctx_i.st.misses == '1) ? ctx_i.st.misses : ctx_i.st.misses + 1'b1;
  assign miss_run_next = (ctx_i.st.miss_run == '1) ? ctx_i.st.miss_run : ctx_i.st.miss_run + 1'b1;

  // ===========================================================================
  // Next context and flags
  // ===========================================================================

  chan_ctx_t    ctx_d;
  demod_flags_t flags_d;

  always_comb begin
    ctx_d   = ctx_i;
    flags_d = '0;

    if (sampling && kind_i == OpSample) begin
      flags_d.good      = 1'b1;
      ctx_d.st.miss_run = '0;

      if (kept) begin
        ctx_d.st.acc_pwr = pwr_sum;
        if (dithered) begin
          ctx_d.st.acc_err = err_sum;
        end
      end

      if (!phase_done) begin
        ctx_d.st.phase_samples = ctx_i.st.phase_samples + 1'b1;
      end else if (!dithered) begin
        flags_d.step_end       = 1'b1;
        ctx_d.st.phase_samples = '0;
      end else begin
        flags_d.phase_end      = 1'b1;
        ctx_d.st.phase_samples = '0;
        ctx_d.st.minus         = !ctx_i.st.minus;

        // The period stays at N - 1 after the last phase. The update start
        // of the mode stage clears it with the rest of the update ctx_i.st.
        if (ctx_i.st.minus) begin
          if (update_done) begin
            flags_d.update_end = 1'b1;
          end else begin
            ctx_d.st.period = ctx_i.st.period + 1'b1;
          end
        end
      end
    end

    if (sampling && kind_i == OpMissing) begin
      flags_d.missing    = 1'b1;
      flags_d.miss_limit = miss_run_next > miss_limit_i;
      ctx_d.st.misses    = misses_next;
      ctx_d.st.miss_run  = miss_run_next;
    end
  end

  // ===========================================================================
  // Stage register
  // ===========================================================================

  chan_ctx_t    ctx_q;
  demod_flags_t flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q   <= '0;
      flags_q <= '0;
    end else begin
      flags_q <= valid_i ? flags_d : '0;
      if (valid_i) begin
        ctx_q <= ctx_d;
      end
    end
  end

  assign ctx_o   = ctx_q;
  assign flags_o = flags_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_KNOWN(a_valid_known, valid_i, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_flags_known, flags_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_good_or_missing, !(flags_o.good && flags_o.missing), clk_i, rst_ni)
  `MPSN_ASSERT(a_update_at_phase, flags_o.update_end |-> flags_o.phase_end && flags_o.good, clk_i,
               rst_ni)
  `MPSN_ASSERT(a_step_in_sweep, flags_o.step_end |-> ctx_o.st.mode == ModeSweep, clk_i, rst_ni)
  `MPSN_ASSERT(a_limit_on_miss, flags_o.miss_limit |-> flags_o.missing, clk_i, rst_ni)
  `MPSN_ASSERT(a_update_ends_plus, flags_o.update_end |-> !ctx_o.st.minus, clk_i, rst_ni)

endmodule
