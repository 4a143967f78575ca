// =============================================================================
// mpsn_lsafe_check.sv : Sample checker, compares and consecutive runs
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_lsafe_check
  import mpsn_lsafe_pkg::*;
#(
    parameter int unsigned NumLasers = 16,
    parameter int unsigned AdcW      = 12
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   sample_valid_i,
    input  laser_t                 sample_laser_i,
    input  kind_e                  sample_kind_i,
    input  logic   [     AdcW-1:0] sample_data_i,
    input  logic                   sample_error_i,
    output laser_t                 check_laser_o,
    input  logic   [     AdcW-1:0] check_limits_i       [NumLimits],
    input  run_t                   trip_count_i,
    input  run_t                   low_count_i,
    input  logic   [NumLasers-1:0] on_i,
    output logic                   result_valid_o,
    output laser_t                 result_laser_o,
    output kind_e                  result_kind_o,
    output logic   [     AdcW-1:0] result_sample_o,
    output logic                   result_over_power_o,
    output logic                   result_over_current_o,
    output logic                   result_under_power_o,
    output logic                   result_warn_o,
    output logic   [     AdcW-1:0] last_power_o         [NumLasers],
    output logic   [     AdcW-1:0] last_current_o       [NumLasers],
    output logic                   error_sample_o,
    output logic                   drop_sample_o
);

  localparam run_t RunMax = '1;

  function automatic logic in_range(laser_t laser);
    return 32'(laser) < NumLasers;
  endfunction

  // ===========================================================================
  // Edge 1: capture
  // ===========================================================================

  logic              s1_valid_q;
  laser_t            s1_laser_q;
  kind_e             s1_kind_q;
  logic   [AdcW-1:0] s1_data_q;
  logic              error_q;
  logic              drop_q;
  logic              accept;

  assign accept = sample_valid_i && in_range(sample_laser_i);

  // The laser register moves only with an in-range sample, so the limit
  // store is always read at a laser that exists
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_laser_q <= '0;
      s1_kind_q  <= KindPower;
      s1_data_q  <= '0;
      error_q    <= 1'b0;
      drop_q     <= 1'b0;
    end else begin
      s1_valid_q <= accept && !sample_error_i;
      error_q    <= accept && sample_error_i;
      drop_q     <= sample_valid_i && !in_range(sample_laser_i);
      if (accept && !sample_error_i) begin
        s1_laser_q <= sample_laser_i;
        s1_kind_q  <= sample_kind_i;
        s1_data_q  <= sample_data_i;
      end
    end
  end

  assign check_laser_o  = s1_laser_q;
  assign error_sample_o = error_q;
  assign drop_sample_o  = drop_q;

  // ===========================================================================
  // Edge 2: limits
  // ===========================================================================

  logic              s2_valid_q;
  laser_t            s2_laser_q;
  kind_e             s2_kind_q;
  logic   [AdcW-1:0] s2_data_q;
  logic   [AdcW-1:0] s2_upper_q;
  logic   [AdcW-1:0] s2_warn_q;
  logic   [AdcW-1:0] s2_low_q;
  logic   [AdcW-1:0] upper_limit;

  // The upper limit is POWER_TRIP for a POWER sample and CURRENT_MAX for a
  // CURRENT sample, so one compare serves both kinds
  assign upper_limit = (s1_kind_q == KindPower) ? check_limits_i[LimitTrip]
                                                : check_limits_i[LimitCurrent];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_laser_q <= '0;
      s2_kind_q  <= KindPower;
      s2_data_q  <= '0;
      s2_upper_q <= '0;
      s2_warn_q  <= '0;
      s2_low_q   <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_laser_q <= s1_laser_q;
        s2_kind_q  <= s1_kind_q;
        s2_data_q  <= s1_data_q;
        s2_upper_q <= upper_limit;
        s2_warn_q  <= check_limits_i[LimitWarn];
        s2_low_q   <= check_limits_i[LimitLow];
      end
    end
  end

  // ===========================================================================
  // Edge 3: compares and runs
  // ===========================================================================

  logic power;
  logic above_upper;
  logic above_warn;
  logic below_low;

  assign power       = s2_kind_q == KindPower;
  assign above_upper = s2_data_q > s2_upper_q;
  assign above_warn  = s2_data_q > s2_warn_q;
  assign below_low   = s2_data_q < s2_low_q;

  function automatic run_t extend(run_t run);
    return (run == RunMax) ? run : run + 1'b1;
  endfunction

  // Runs are read and written back in this stage, so a second sample of the
  // laser one cycle behind sees the first one's update
  run_t                 over_run_q   [NumLasers];
  run_t                 over_run_d   [NumLasers];
  run_t                 current_run_q[NumLasers];
  run_t                 current_run_d[NumLasers];
  run_t                 under_run_q  [NumLasers];
  run_t                 under_run_d  [NumLasers];

  // AND-OR reads on the decoded laser number of the registered sample
  logic [NumLasers-1:0] s2_pick;
  run_t                 over_run;
  run_t                 current_run;
  run_t                 under_run;
  run_t                 over_next;
  run_t                 current_next;
  run_t                 under_next;
  logic                 on_now;

  always_comb begin
    over_run    = '0;
    current_run = '0;
    under_run   = '0;
    for (int n = 0; n < NumLasers; n++) begin
      s2_pick[n] = s2_laser_q == laser_t'(n);
      over_run |= over_run_q[n] & {RunW{s2_pick[n]}};
      current_run |= current_run_q[n] & {RunW{s2_pick[n]}};
      under_run |= under_run_q[n] & {RunW{s2_pick[n]}};
    end
  end

  assign on_now       = |(on_i & s2_pick);
  assign over_next    = above_upper ? extend(over_run) : '0;
  assign current_next = above_upper ? extend(current_run) : '0;
  assign under_next   = below_low ? extend(under_run) : '0;

  always_comb begin
    over_run_d    = over_run_q;
    current_run_d = current_run_q;
    under_run_d   = under_run_q;
    for (int n = 0; n < NumLasers; n++) begin
      if (s2_valid_q && s2_pick[n]) begin
        if (power) begin
          over_run_d[n]  = over_next;
          under_run_d[n] = under_next;
        end else begin
          current_run_d[n] = current_next;
        end
      end
      if (!on_i[n]) begin
        under_run_d[n] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < NumLasers; n++) begin
        over_run_q[n]    <= '0;
        current_run_q[n] <= '0;
        under_run_q[n]   <= '0;
      end
    end else begin
      over_run_q    <= over_run_d;
      current_run_q <= current_run_d;
      under_run_q   <= under_run_d;
    end
  end

  // ===========================================================================
  // Edge 3: last samples
  // ===========================================================================

  logic [AdcW-1:0] last_power_q  [NumLasers];
  logic [AdcW-1:0] last_current_q[NumLasers];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < NumLasers; n++) begin
        last_power_q[n]   <= '0;
        last_current_q[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NumLasers; n++) begin
        if (s2_valid_q && s2_pick[n]) begin
          if (power) begin
            last_power_q[n] <= s2_data_q;
          end else begin
            last_current_q[n] <= s2_data_q;
          end
        end
      end
    end
  end

  assign last_power_o   = last_power_q;
  assign last_current_o = last_current_q;

  // ===========================================================================
  // Edge 3: results
  // ===========================================================================

  logic              result_valid_q;
  laser_t            result_laser_q;
  kind_e             result_kind_q;
  logic   [AdcW-1:0] result_sample_q;
  logic              over_power_q;
  logic              over_current_q;
  logic              under_power_q;
  logic              warn_q;

  // A count of zero acts as one with no special case, because a run that
  // meets its condition has just been extended to at least one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q  <= 1'b0;
      result_laser_q  <= '0;
      result_kind_q   <= KindPower;
      result_sample_q <= '0;
      over_power_q    <= 1'b0;
      over_current_q  <= 1'b0;
      under_power_q   <= 1'b0;
      warn_q          <= 1'b0;
    end else begin
      result_valid_q <= s2_valid_q;
      over_power_q   <= s2_valid_q && power && above_upper && (over_next >= trip_count_i);
      over_current_q <= s2_valid_q && !power && above_upper && (current_next >= trip_count_i);
      under_power_q  <= s2_valid_q && power && on_now && below_low && (under_next >= low_count_i);
      warn_q         <= s2_valid_q && power && above_warn;
      if (s2_valid_q) begin
        result_laser_q  <= s2_laser_q;
        result_kind_q   <= s2_kind_q;
        result_sample_q <= s2_data_q;
      end
    end
  end

  assign result_valid_o        = result_valid_q;
  assign result_laser_o        = result_laser_q;
  assign result_kind_o         = result_kind_q;
  assign result_sample_o       = result_sample_q;
  assign result_over_power_o   = over_power_q;
  assign result_over_current_o = over_current_q;
  assign result_under_power_o  = under_power_q;
  assign result_warn_o         = warn_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A run moves only to zero, stays, or counts up by one short of RunMax, so it never wraps
  function automatic logic legal_step(run_t run, run_t next);
    return next == '0 || next == run || (run != RunMax && next == run + 1'b1);
  endfunction

  `MPSN_ASSERT_INIT(c_lasers, NumLasers >= 1 && NumLasers <= MaxLasers)
  `MPSN_ASSERT_INIT(c_adc_width, AdcW >= 10 && AdcW <= SampleW)

  `MPSN_ASSERT_KNOWN(a_sample_valid_known, sample_valid_i, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_sample_known,
                     sample_valid_i ? {sample_laser_i, sample_kind_i, sample_error_i} : '0, clk_i,
                     rst_ni)
  `MPSN_ASSERT_KNOWN(a_on_known, on_i, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_result_known, {result_valid_o, result_over_power_o, result_over_current_o,
                                      result_under_power_o, result_warn_o, error_sample_o,
                                      drop_sample_o}, clk_i, rst_ni)

  `MPSN_ASSERT(a_s1_laser_in_range, in_range(s1_laser_q), clk_i, rst_ni)
  `MPSN_ASSERT(a_s2_laser_in_range, in_range(s2_laser_q), clk_i, rst_ni)
  `MPSN_ASSERT(a_counts_exclusive, !(error_sample_o && drop_sample_o), clk_i, rst_ni)

  // At most one cause from one result, and each flag only with its own kind
  logic [2:0] result_causes;
  logic [1:0] result_power_flags;

  assign result_causes      = {result_over_power_o, result_over_current_o, result_under_power_o};
  assign result_power_flags = {result_over_power_o, result_under_power_o};

  `MPSN_ASSERT(a_flags_with_result, !result_valid_o |-> !(|result_causes || result_warn_o), clk_i,
               rst_ni)
  `MPSN_ASSERT(a_power_flags_of_kind, result_kind_o == KindCurrent |-> !(|result_power_flags),
               clk_i, rst_ni)
  `MPSN_ASSERT(a_warn_of_kind, result_kind_o == KindCurrent |-> !result_warn_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_current_of_kind, result_kind_o == KindPower |-> !result_over_current_o, clk_i,
               rst_ni)
  `MPSN_ASSERT(a_causes_one_hot, $onehot0(result_causes), clk_i, rst_ni)
  `MPSN_ASSERT(a_s2_follows, s1_valid_q |=> s2_valid_q && s2_laser_q == $past(s1_laser_q), clk_i,
               rst_ni)

  for (genvar n = 0; n < NumLasers; n++) begin : g_check
    `MPSN_ASSERT(a_result_follows,
                 s2_valid_q && s2_pick[n] |=> result_valid_o && result_laser_o == laser_t'(n),
                 clk_i, rst_ni)
    `MPSN_ASSERT(a_over_run_step, legal_step(over_run_q[n], over_run_d[n]), clk_i, rst_ni)
    `MPSN_ASSERT(a_current_run_step, legal_step(current_run_q[n], current_run_d[n]), clk_i, rst_ni)
    `MPSN_ASSERT(a_under_run_step, legal_step(under_run_q[n], under_run_d[n]), clk_i, rst_ni)
    `MPSN_ASSERT(a_over_run_holds,
                 s2_valid_q && s2_pick[n] && power && above_upper && over_run_q[n] == RunMax |->
                 over_run_d[n] == RunMax,
                 clk_i, rst_ni)
    `MPSN_ASSERT(a_current_run_holds,
                 s2_valid_q && s2_pick[n] && !power && above_upper && current_run_q[n] == RunMax
                 |-> current_run_d[n] == RunMax,
                 clk_i, rst_ni)
    `MPSN_ASSERT(a_under_run_off, !on_i[n] |=> under_run_q[n] == '0, clk_i, rst_ni)
  end

  `MPSN_COVER(v_back_to_back, s1_valid_q && s2_valid_q && s1_laser_q == s2_laser_q, clk_i, rst_ni)
  `MPSN_COVER(v_run_at_max, s2_valid_q && power && above_upper && over_run == RunMax, clk_i, rst_ni)

endmodule
