// =============================================================================
// mpsn_wlock_demod_props_tb.sv : Demodulator proof properties as concurrent SVA
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_wlock_demod_props_tb;

  import mpsn_wlock_pkg::*;

  localparam int unsigned CountW = 12;
  localparam int unsigned Cycles = 400000;

  logic           clk;
  logic           rst_n;
  logic           valid;
  op_kind_e       kind;
  logic           locked;
  sample_t        sample;
  run_t           miss_limit;
  logic     [3:0] blank;
  logic     [2:0] k_log2;
  logic     [2:0] n_log2;

  initial begin
    clk = 1'b0;
    forever #1.111 clk = !clk;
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
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .valid_i     (valid),
      .kind_i      (kind),
      .sample_i    (sample),
      .miss_limit_i(miss_limit),
      .ctx_i       (ctx_in),
      .ctx_o       (ctx_out),
      .flags_o     (flags)
  );

  // The update starts after reset and after every update end, at the next
  // operation. The accumulators are cleared before every operation, so each
  // kept sample shows alone in the context that comes out.
  assign start = start_pending_q || flags.update_end;

  always_comb begin
    ctx_in            = ctx_out;
    ctx_in.st.mode    = locked ? ModeLocked : ModeLocking;
    ctx_in.st.acc_err = '0;
    ctx_in.st.acc_pwr = '0;
    if (start) begin
      ctx_in.st.phase_samples = '0;
      ctx_in.st.period        = '0;
      ctx_in.st.minus         = 1'b0;
      ctx_in.st.blank         = blank;
      ctx_in.st.k_log2        = k_log2;
      ctx_in.st.n_log2        = n_log2;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_pending_q <= 1'b1;
      blank_q         <= '0;
      k_log2_q        <= '0;
      n_log2_q        <= '0;
      out_valid_q     <= 1'b0;
      out_kind_q      <= OpTick;
      out_sample_q    <= '0;
    end else begin
      start_pending_q <= start && !valid;
      out_valid_q     <= valid;
      if (valid) begin
        out_kind_q   <= kind;
        out_sample_q <= sample;
      end
      if (valid && start) begin
        blank_q  <= blank;
        k_log2_q <= k_log2;
        n_log2_q <= n_log2;
      end
    end
  end

  logic              kept;
  logic              kept_plus;
  logic              kept_minus;
  logic              good;
  logic [CountW-1:0] plus_total;
  logic [CountW-1:0] minus_total;
  logic [CountW-1:0] good_total;
  logic [CountW-1:0] half_size;
  logic [CountW-1:0] update_size;

  assign kept        = out_valid_q && ctx_out.st.acc_pwr != '0;
  assign kept_plus   = kept && !ctx_out.st.acc_err[AccW-1];
  assign kept_minus  = kept && ctx_out.st.acc_err[AccW-1];
  assign good        = out_valid_q && out_kind_q == OpSample;

  assign plus_total  = plus_q + CountW'(kept_plus);
  assign minus_total = minus_q + CountW'(kept_minus);
  assign good_total  = good_q + CountW'(good);

  assign half_size   = CountW'(1) << (4'(k_log2_q) + 4'(n_log2_q));
  assign update_size = (CountW'(blank_q) + (CountW'(1) << k_log2_q)) << (4'(n_log2_q) + 4'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plus_q  <= '0;
      minus_q <= '0;
      good_q  <= '0;
    end else if (flags.update_end) begin
      plus_q  <= '0;
      minus_q <= '0;
      good_q  <= '0;
    end else begin
      plus_q  <= plus_total;
      minus_q <= minus_total;
      good_q  <= good_total;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic signed [AccW-1:0] sample_term;

  assign sample_term = $signed(AccW'(out_sample_q));

  `MPSN_ASSERT(p_plus_half, flags.update_end |-> plus_total == half_size, clk, rst_n)
  `MPSN_ASSERT(p_minus_half, flags.update_end |-> minus_total == half_size, clk, rst_n)
  `MPSN_ASSERT(p_update_length, flags.update_end |-> good_total == update_size, clk, rst_n)
  `MPSN_ASSERT(p_plus_bound, plus_total <= half_size, clk, rst_n)
  `MPSN_ASSERT(p_minus_bound, minus_total <= half_size, clk, rst_n)
  `MPSN_ASSERT(p_length_bound, good_total <= update_size, clk, rst_n)
  `MPSN_ASSERT(p_kept_good, kept |-> good, clk, rst_n)
  `MPSN_ASSERT(
      p_kept_value,
      kept |-> ctx_out.st.acc_pwr == AccW'(out_sample_q) && (ctx_out.st.acc_err == sample_term || ctx_out.st.acc_err == -sample_term),
      clk, rst_n)
  `MPSN_ASSERT(p_flags_good, out_valid_q |-> flags.good == good, clk, rst_n)
  `MPSN_ASSERT(p_flags_missing, out_valid_q |-> flags.missing == (out_kind_q == OpMissing), clk,
               rst_n)

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int   updates = 0;
  int   missed_updates = 0;
  int   miss_limits = 0;
  logic missed_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flags.update_end) begin
      missed_q <= 1'b0;
    end else if (flags.missing) begin
      missed_q <= 1'b1;
    end
    if (rst_n && flags.update_end) begin
      updates <= updates + 1;
      if (missed_q) begin
        missed_updates <= missed_updates + 1;
      end
    end
    if (rst_n && flags.miss_limit) begin
      miss_limits <= miss_limits + 1;
    end
  end

  // A kind, from mostly samples to mostly missing ones
  function automatic op_kind_e random_kind(int unsigned miss_bias);
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < miss_bias) begin
      return OpMissing;
    end
    case ($urandom_range(
        9
    ))
      0:       return OpTick;
      1:       return OpRead;
      2:       return OpWrite;
      3:       return OpCommand;
      default: return OpSample;
    endcase
  endfunction

  initial begin
    int unsigned valid_bias;
    int unsigned miss_bias;
    rst_n      = 1'b0;
    valid      = 1'b0;
    kind       = OpSample;
    locked     = 1'b0;
    sample     = '0;
    miss_limit = '0;
    blank      = '0;
    k_log2     = '0;
    n_log2     = '0;
    valid_bias = 50;
    miss_bias  = 10;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % 1000 == 0) begin
        valid_bias = $urandom_range(100, 20);
        miss_bias  = $urandom_range(15);
        miss_limit = run_t'($urandom_range(12));
      end
      valid  = $urandom_range(99) < valid_bias;
      kind   = random_kind(miss_bias);
      locked = $urandom_range(1);
      sample = sample_t'($urandom_range(16'hFFFF, 1));

      // Latched values within the profile limits, biased small
      blank  = 4'($urandom_range(3) == 0 ? $urandom_range(15) : $urandom_range(2));
      k_log2 = 3'($urandom_range(3) == 0 ? $urandom_range(MaxKLog2) : $urandom_range(2));
      n_log2 = 3'($urandom_range(3) == 0 ? $urandom_range(MaxNLog2) : $urandom_range(2));

      // Reset held across a rising edge, now and then
      if ($urandom_range(19999) == 0) begin
        rst_n = 1'b0;
        @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
      end
      @(negedge clk);
    end

    $display("%0d updates, %0d with missing samples, %0d miss limits", updates, missed_updates,
             miss_limits);
    if (updates > 1000 && missed_updates > 100 && miss_limits > 10) begin
      $display("TEST PASSED");
    end else begin
      $display("too few updates to exercise the properties");
      $display("TEST FAILED");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (Cycles + 10000) @(posedge clk);
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule
