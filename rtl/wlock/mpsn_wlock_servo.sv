// =============================================================================
// mpsn_wlock_servo.sv : Proportional-integral servo of the lock engine
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_wlock_servo
  import mpsn_wlock_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       in_valid_i,
    input  servo_in_t  in_i,
    output logic       out_valid_o,
    output servo_out_t out_o
);

  localparam int unsigned ShiftW = 4;
  localparam int unsigned ErrWideW = AccW + 2;
  localparam int unsigned OffsetW = ErrorW + 2;
  localparam int unsigned BoundW = CodeW + 2;
  localparam int unsigned ProductW = 2 * ErrorW;
  localparam int unsigned GainShiftMax = 31;
  localparam int unsigned GainW = 16 + GainShiftMax;
  localparam int unsigned WideW = GainW + ErrorW;
  localparam int unsigned Digits = ErrorW / 2;
  localparam int unsigned PartW = 16;
  localparam int unsigned Parts = (WideW + PartW - 1) / PartW;

  // Radix-4 digit of the error, -2 to +2
  typedef struct packed {
    logic neg;
    logic two;
    logic one;
  } digit_t;

  typedef digit_t [Digits-1:0] digits_t;

  function automatic digits_t digits_of(logic [ErrorW-1:0] value);
    logic    [ErrorW:0] bits;
    digits_t            digits;
    bits = {value, 1'b0};
    for (int d = 0; d < Digits; d++) begin
      digits[d].neg = bits[2*d+2];
      digits[d].two = (bits[2*d+2] && !bits[2*d+1] && !bits[2*d]) ||
                      (!bits[2*d+2] && bits[2*d+1] && bits[2*d]);
      digits[d].one = bits[2*d+1] ^ bits[2*d];
    end
    return digits;
  endfunction

  localparam int unsigned SumW = IntegW + 1;

  localparam logic signed [ErrWideW-1:0] ErrorMax = ErrWideW'(2 ** (ErrorW - 1) - 1);
  localparam logic signed [ErrWideW-1:0] ErrorMin = -ErrWideW'(2 ** (ErrorW - 1));
  localparam digits_t DigitsMax = digits_of(ErrorMax[ErrorW-1:0]);
  localparam digits_t DigitsMin = digits_of(ErrorMin[ErrorW-1:0]);

  logic        [ServoStages-1:0] valid_q;

  // ===========================================================================
  // Stage 1: error, mean power, window and slew bounds
  // ===========================================================================

  logic signed [       AccW-1:0] demod_shifted;
  logic signed [       AccW-1:0] demod_steered;
  logic signed [    OffsetW-1:0] error_offset;
  logic signed [   ErrWideW-1:0] error_wide;
  logic signed [     ErrorW-1:0] error;
  logic        [     ShiftW-1:0] power_shift;
  sample_t                       power_mean;
  logic        [        CodeW:0] window_low;
  logic signed [     BoundW-1:0] window_high;
  logic signed [     BoundW-1:0] slew_floor;
  logic        [        CodeW:0] slew_ceiling;

  // The drop and through ports see opposite error signs. With -d = ~d + 1,
  // the negation and the setpoint subtraction share one adder.
  assign demod_shifted = in_i.acc_err >>> in_i.err_shift;
  assign demod_steered = in_i.polarity ? ~demod_shifted : demod_shifted;
  assign error_offset  = OffsetW'(in_i.polarity) - OffsetW'(in_i.setpoint);
  assign error_wide    = ErrWideW'(demod_steered) + ErrWideW'(error_offset);

  // The digits of the error for the products are chosen beside the error
  // itself, so the product stage starts from registered row selects
  digits_t error_digits;

  always_comb begin
    if (error_wide > ErrorMax) begin
      error        = ErrorMax[ErrorW-1:0];
      error_digits = DigitsMax;
    end else if (error_wide < ErrorMin) begin
      error        = ErrorMin[ErrorW-1:0];
      error_digits = DigitsMin;
    end else begin
      error        = error_wide[ErrorW-1:0];
      error_digits = digits_of(error_wide[ErrorW-1:0]);
    end
  end

  // Mean of the 2KN kept samples, which always fits a sample
  assign power_shift = ShiftW'(in_i.k_log2) + ShiftW'(in_i.n_log2) + ShiftW'(1);
  assign power_mean  = SampleW'(in_i.acc_pwr >> power_shift);

  // Gains moved up by 31 less their shift, so that the top bits of each
  // product are the shifted product and no shifter follows the multiplier
  logic signed [GainW-1:0] ki_wide;
  logic signed [GainW-1:0] kp_wide;

  assign ki_wide = GainW'(in_i.ki) <<< (5'(GainShiftMax) - in_i.ki_shift);
  assign kp_wide = GainW'(in_i.kp) <<< (5'(GainShiftMax) - in_i.kp_shift);

  // Window and slew bounds, without wrap
  assign window_low = {1'b0, in_i.win_min} + {1'b0, in_i.amp};
  assign window_high = $signed({2'b00, in_i.win_max}) - $signed({2'b00, in_i.amp});
  assign slew_floor = $signed({2'b00, in_i.bias}) - $signed({2'b00, in_i.slew});
  assign slew_ceiling = {1'b0, in_i.bias} + {1'b0, in_i.slew};

  logic signed [ErrorW-1:0] s1_error_q;
  sample_t                  s1_power_q;
  code_t                    s1_low_q;
  code_t                    s1_high_q;
  logic                     s1_empty_q;
  logic signed [BoundW-1:0] s1_floor_q;
  logic        [   CodeW:0] s1_ceiling_q;
  logic signed [IntegW-1:0] s1_integ_q;
  logic signed [ GainW-1:0] s1_kp_q;
  logic signed [ GainW-1:0] s1_ki_q;

  // Each product has its own copy of the digits for every 16 columns, so
  // that no select drives a whole row
  (* keep *)digits_t                  s1_ki_digits_q[Parts];
  (* keep *)digits_t                  s1_kp_digits_q[Parts];

  // Only a non-empty window is used, and its bounds then fit a code
  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s1_error_q   <= error;
      s1_power_q   <= power_mean;
      s1_low_q     <= window_low[CodeW-1:0];
      s1_high_q    <= window_high[CodeW-1:0];
      s1_empty_q   <= $signed({1'b0, window_low}) > window_high;
      s1_floor_q   <= slew_floor;
      s1_ceiling_q <= slew_ceiling;
      s1_integ_q   <= in_i.integ;
      s1_kp_q      <= kp_wide;
      s1_ki_q      <= ki_wide;
      for (int part = 0; part < Parts; part++) begin
        s1_ki_digits_q[part] <= error_digits;
        s1_kp_digits_q[part] <= error_digits;
      end
    end
  end

  // ===========================================================================
  // Stage 2: gain products
  // ===========================================================================

  logic signed [WideW-1:0] integral_product;
  logic signed [WideW-1:0] proportional_product;
  logic        [ ErrorW:0] error_abs;

  // Sum of the digit rows. A negative row is its complement plus one at
  // its lowest column.
  function automatic logic [WideW-1:0] product_of(digits_t digit_copies[Parts],
                                                  logic signed [GainW-1:0] gain);
    logic   [  WideW:0] extended;
    logic   [WideW-1:0] row;
    logic   [WideW-1:0] sum;
    digit_t             digit;
    extended = {WideW'(gain), 1'b0};
    sum      = '0;
    for (int d = 0; d < Digits; d++) begin
      row = '0;
      for (int column = 2 * d; column < WideW; column++) begin
        digit = digit_copies[column/PartW][d];
        row[column] = ((digit.one && extended[column-2*d+1]) ||
                       (digit.two && extended[column-2*d])) ^ digit.neg;
      end
      digit = digit_copies[(2*d)/PartW][d];
      sum   = sum + row + (WideW'(digit.neg) << (2 * d));
    end
    return sum;
  endfunction

  assign integral_product     = $signed(product_of(s1_ki_digits_q, s1_ki_q));
  assign proportional_product = $signed(product_of(s1_kp_digits_q, s1_kp_q));
  assign error_abs            = s1_error_q[ErrorW-1] ? -{1'b1, s1_error_q} : {1'b0, s1_error_q};

  // Window bounds less the integrator
  logic signed [SumW-1:0] integ_low_gap;
  logic signed [SumW-1:0] integ_high_gap;

  assign integ_low_gap  = $signed({3'b000, s1_low_q, {IntegFracW{1'b0}}}) - SumW'(s1_integ_q);
  assign integ_high_gap = $signed({3'b000, s1_high_q, {IntegFracW{1'b0}}}) - SumW'(s1_integ_q);

  logic signed [  ErrorW-1:0] s2_error_q;
  logic        [    ErrorW:0] s2_error_abs_q;
  sample_t                    s2_power_q;
  code_t                      s2_low_q;
  code_t                      s2_high_q;
  logic                       s2_empty_q;
  logic signed [  BoundW-1:0] s2_floor_q;
  logic        [     CodeW:0] s2_ceiling_q;
  logic signed [  IntegW-1:0] s2_integ_q;
  logic signed [    SumW-1:0] s2_integ_low_gap_q;
  logic signed [    SumW-1:0] s2_integ_high_gap_q;
  logic signed [ProductW-1:0] s2_integral_q;
  logic signed [ProductW-1:0] s2_proportional_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      s2_error_q          <= s1_error_q;
      s2_error_abs_q      <= error_abs;
      s2_power_q          <= s1_power_q;
      s2_low_q            <= s1_low_q;
      s2_high_q           <= s1_high_q;
      s2_empty_q          <= s1_empty_q;
      s2_floor_q          <= s1_floor_q;
      s2_ceiling_q        <= s1_ceiling_q;
      s2_integ_q          <= s1_integ_q;
      s2_integ_low_gap_q  <= integ_low_gap;
      s2_integ_high_gap_q <= integ_high_gap;
      s2_integral_q       <= ProductW'(integral_product >>> GainShiftMax);
      s2_proportional_q   <= ProductW'(proportional_product >>> GainShiftMax);
    end
  end

  // ===========================================================================
  // Stage 3: integrator with anti-windup clamp
  // ===========================================================================

  logic signed [ProductW-1:0] integral_term;
  logic signed [ProductW-1:0] proportional_term;
  logic signed [    SumW-1:0] integ_sum;
  logic signed [    SumW-1:0] integ_low;
  logic signed [    SumW-1:0] integ_high;
  logic                       integ_under;
  logic                       integ_over;
  logic signed [  IntegW-1:0] integ_next;

  assign integral_term     = s2_integral_q;
  assign proportional_term = s2_proportional_q;
  assign integ_sum         = SumW'(s2_integ_q) + SumW'(integral_term);
  assign integ_low         = $signed({3'b000, s2_low_q, {IntegFracW{1'b0}}});
  assign integ_high        = $signed({3'b000, s2_high_q, {IntegFracW{1'b0}}});

  // The term is compared with the bounds less the integrator, so the compare
  // runs beside the add instead of after it. The window lies inside the
  // 34-bit range, so clamping the wide sum gives the same integrator as
  // saturating it first.
  assign integ_under       = SumW'(integral_term) < s2_integ_low_gap_q;
  assign integ_over        = SumW'(integral_term) > s2_integ_high_gap_q;

  always_comb begin
    if (integ_under) begin
      integ_next = integ_low[IntegW-1:0];
    end else if (integ_over) begin
      integ_next = integ_high[IntegW-1:0];
    end else begin
      integ_next = integ_sum[IntegW-1:0];
    end
  end

  // Target bounds less the proportional term. The target exceeds hi only
  // once the sum reaches (hi + 1) x 2^16, so the top bound has all fraction
  // bits set.
  logic signed [SumW-1:0] target_top;
  logic signed [SumW-1:0] target_low_gap;
  logic signed [SumW-1:0] target_high_gap;

  assign target_top      = $signed({3'b000, s2_high_q, {IntegFracW{1'b1}}});
  assign target_low_gap  = integ_low - SumW'(proportional_term);
  assign target_high_gap = target_top - SumW'(proportional_term);

  logic signed [  ErrorW-1:0] s3_error_q;
  logic        [    ErrorW:0] s3_error_abs_q;
  sample_t                    s3_power_q;
  code_t                      s3_low_q;
  code_t                      s3_high_q;
  logic                       s3_empty_q;
  logic signed [  BoundW-1:0] s3_floor_q;
  logic        [     CodeW:0] s3_ceiling_q;
  logic signed [  IntegW-1:0] s3_integ_q;
  logic signed [    SumW-1:0] s3_integ_sum_q;
  logic signed [ProductW-1:0] s3_proportional_q;
  logic signed [    SumW-1:0] s3_target_low_gap_q;
  logic signed [    SumW-1:0] s3_target_high_gap_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      s3_error_q           <= s2_error_q;
      s3_error_abs_q       <= s2_error_abs_q;
      s3_power_q           <= s2_power_q;
      s3_low_q             <= s2_low_q;
      s3_high_q            <= s2_high_q;
      s3_empty_q           <= s2_empty_q;
      s3_floor_q           <= s2_floor_q;
      s3_ceiling_q         <= s2_ceiling_q;
      s3_integ_q           <= integ_next;
      s3_integ_sum_q       <= integ_sum;
      s3_proportional_q    <= proportional_term;
      s3_target_low_gap_q  <= target_low_gap;
      s3_target_high_gap_q <= target_high_gap;
    end
  end

  // ===========================================================================
  // Stage 4: target and slew-limited bias
  // ===========================================================================

  // With the integrator inside the window, the sum with the proportional
  // term cannot leave the 34-bit range, so it needs no saturation. The window
  // compares run beside the add, against the gaps of stage 3.
  code_t target_level;
  code_t target;
  logic  target_rail;
  code_t bias_next;

  assign target_level = CodeW'((SumW'(s3_integ_q) + SumW'(s3_proportional_q)) >>> IntegFracW);

  always_comb begin
    if (SumW'(s3_integ_q) < s3_target_low_gap_q) begin
      target = s3_low_q;
    end else if (SumW'(s3_integ_q) > s3_target_high_gap_q) begin
      target = s3_high_q;
    end else begin
      target = target_level;
    end
  end

  // Rail tests the code the servo asks for before the anti-windup clamp, so
  // a resonance just inside the window edge does not count as rail. The sum
  // needs no saturation, because saturating it keeps it outside the window.
  assign target_rail = (s3_integ_sum_q < s3_target_low_gap_q) || (s3_integ_sum_q > s3_target_high_gap_q);

  always_comb begin
    if ($signed({2'b00, target}) < s3_floor_q) begin
      bias_next = s3_floor_q[CodeW-1:0];
    end else if ({1'b0, target} > s3_ceiling_q) begin
      bias_next = s3_ceiling_q[CodeW-1:0];
    end else begin
      bias_next = target;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      out_o.error        <= s3_error_q;
      out_o.error_abs    <= s3_error_abs_q;
      out_o.power        <= s3_power_q;
      out_o.integ        <= s3_integ_q;
      out_o.target       <= target;
      out_o.rail         <= target_rail;
      out_o.window_empty <= s3_empty_q;
      out_o.bias         <= bias_next;
    end
  end

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ServoStages-2:0], in_valid_i};
    end
  end

  assign out_valid_o = valid_q[ServoStages-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_INIT(c_four_stages, ServoStages == 4)

`ifndef SYNTHESIS
  logic signed [BoundW-1:0] bias_wide;
  logic                     integ_inside;
  logic                     target_inside;
  logic                     bias_inside;

  assign bias_wide     = $signed({2'b00, bias_next});
  assign integ_inside  = (SumW'(integ_next) >= integ_low) && (SumW'(integ_next) <= integ_high);
  assign target_inside = (target >= s3_low_q) && (target <= s3_high_q);
  assign bias_inside   = (bias_wide >= s3_floor_q) && (bias_wide <= $signed({1'b0, s3_ceiling_q}));
`endif

  // Results of an empty window are never stored, so only a usable one is checked
  `MPSN_ASSERT(a_integ_in_window, valid_q[1] && !s2_empty_q |-> integ_inside, clk_i, rst_ni)
  `MPSN_ASSERT(a_target_in_window, valid_q[2] && !s3_empty_q |-> target_inside, clk_i, rst_ni)
  `MPSN_ASSERT(a_step_within_slew, valid_q[2] |-> bias_inside, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_out_valid_known, out_valid_o, clk_i, rst_ni)

endmodule
