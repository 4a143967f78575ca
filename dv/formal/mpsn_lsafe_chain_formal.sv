// =============================================================================
// mpsn_lsafe_chain_formal.sv : Over-limit shutdown proof harness of the checker chain
// =============================================================================

module mpsn_lsafe_chain_formal
  import mpsn_lsafe_pkg::*;
#(
    parameter int unsigned NumLasers  = 2,
    parameter int unsigned AdcW       = 10,
    parameter int unsigned TickCycles = 2,
    parameter int unsigned MaxTimer   = 3
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 sample_valid_i,
    input laser_t               sample_laser_i,
    input kind_e                sample_kind_i,
    input logic [     AdcW-1:0] sample_data_i,
    input logic                 sample_error_i,
    input run_t                 trip_count_i,
    input run_t                 low_count_i,
    input logic                 lim_write_i,
    input laser_t               lim_laser_i,
    input limit_e               lim_sel_i,
    input logic [     AdcW-1:0] lim_value_i,
    input logic                 inject_i,
    input laser_t               inject_laser_i,
    input limit_e               inject_sel_i,
    input logic                 cmd_valid_i,
    input laser_t               cmd_laser_i,
    input cmd_e                 cmd_code_i,
    input logic                 scope_write_i,
    input laser_t               scope_laser_i,
    input scope_e               scope_i,
    input group_t               group_i,
    input logic                 clear_global_i,
    input timeout_t             sample_timeout_i,
    input settle_t              settle_i,
    input logic [NumLasers-1:0] trip_seen_i,
    input logic                 interlock_seen_i,
    input logic                 clock_fault_i,
    input logic                 clock_live_i,
    input logic                 ref_stale_i
);

  // ===========================================================================
  // Limit store, checker and laser control as connected in the top
  // ===========================================================================

  laser_t                   check_laser;
  logic     [     AdcW-1:0] check_limits       [NumLimits];
  laser_t                   host_laser;
  logic     [     AdcW-1:0] host_limits        [NumLimits];
  logic     [NumLasers-1:0] limits_ok;
  logic     [NumLasers-1:0] parity_bad;
  logic     [NumLasers-1:0] on;
  logic                     result_valid;
  laser_t                   result_laser;
  kind_e                    result_kind;
  logic     [     AdcW-1:0] result_sample;
  logic                     result_over_power;
  logic                     result_over_current;
  logic                     result_under_power;
  logic                     result_warn;
  logic     [     AdcW-1:0] last_power         [NumLasers];
  logic     [     AdcW-1:0] last_current       [NumLasers];
  logic                     error_sample;
  logic                     drop_sample;
  state_e                   state              [NumLasers];
  causes_t                  causes             [NumLasers];
  scope_e                   scope              [NumLasers];
  group_t                   group              [NumLasers];
  logic     [NumLasers-1:0] held;
  globals_t                 global_latched;
  globals_t                 global_live;
  logic     [NumLasers-1:0] fault_enter;
  globals_t                 global_rise;
  logic                     warn_valid;
  laser_t                   warn_laser;
  logic                     first_valid;
  logic                     first_global;
  laser_t                   first_laser;
  cause_e                   first_cause;
  logic                     first_sample_valid;
  logic     [     AdcW-1:0] first_sample;
  logic     [NumLasers-1:0] trip_clear;
  logic                     interlock_clear;
  logic     [NumLasers-1:0] enable;
  logic                     fault;

  mpsn_lsafe_limits #(
      .NumLasers(NumLasers),
      .AdcW     (AdcW)
  ) u_limits (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (lim_write_i),
      .write_laser_i (lim_laser_i),
      .write_sel_i   (lim_sel_i),
      .write_value_i (lim_value_i),
      .inject_i      (inject_i),
      .inject_laser_i(inject_laser_i),
      .inject_sel_i  (inject_sel_i),
      .check_laser_i (check_laser),
      .check_limits_o(check_limits),
      .host_laser_i  (host_laser),
      .host_limits_o (host_limits),
      .limits_ok_o   (limits_ok),
      .parity_bad_o  (parity_bad)
  );

  mpsn_lsafe_check #(
      .NumLasers(NumLasers),
      .AdcW     (AdcW)
  ) u_check (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .sample_valid_i       (sample_valid_i),
      .sample_laser_i       (sample_laser_i),
      .sample_kind_i        (sample_kind_i),
      .sample_data_i        (sample_data_i),
      .sample_error_i       (sample_error_i),
      .check_laser_o        (check_laser),
      .check_limits_i       (check_limits),
      .trip_count_i         (trip_count_i),
      .low_count_i          (low_count_i),
      .on_i                 (on),
      .result_valid_o       (result_valid),
      .result_laser_o       (result_laser),
      .result_kind_o        (result_kind),
      .result_sample_o      (result_sample),
      .result_over_power_o  (result_over_power),
      .result_over_current_o(result_over_current),
      .result_under_power_o (result_under_power),
      .result_warn_o        (result_warn),
      .last_power_o         (last_power),
      .last_current_o       (last_current),
      .error_sample_o       (error_sample),
      .drop_sample_o        (drop_sample)
  );

  mpsn_lsafe_ctrl #(
      .NumLasers (NumLasers),
      .AdcW      (AdcW),
      .TickCycles(TickCycles)
  ) u_ctrl (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .result_valid_i       (result_valid),
      .result_laser_i       (result_laser),
      .result_kind_i        (result_kind),
      .result_sample_i      (result_sample),
      .result_over_power_i  (result_over_power),
      .result_over_current_i(result_over_current),
      .result_under_power_i (result_under_power),
      .result_warn_i        (result_warn),
      .on_o                 (on),
      .cmd_valid_i          (cmd_valid_i),
      .cmd_laser_i          (cmd_laser_i),
      .cmd_code_i           (cmd_code_i),
      .scope_write_i        (scope_write_i),
      .scope_laser_i        (scope_laser_i),
      .scope_i              (scope_i),
      .group_i              (group_i),
      .clear_global_i       (clear_global_i),
      .sample_timeout_i     (sample_timeout_i),
      .settle_i             (settle_i),
      .state_o              (state),
      .causes_o             (causes),
      .scope_o              (scope),
      .group_o              (group),
      .held_o               (held),
      .global_o             (global_latched),
      .global_live_o        (global_live),
      .fault_enter_o        (fault_enter),
      .global_rise_o        (global_rise),
      .warn_valid_o         (warn_valid),
      .warn_laser_o         (warn_laser),
      .first_valid_o        (first_valid),
      .first_global_o       (first_global),
      .first_laser_o        (first_laser),
      .first_cause_o        (first_cause),
      .first_sample_valid_o (first_sample_valid),
      .first_sample_o       (first_sample),
      .parity_bad_i         (parity_bad),
      .trip_seen_i          (trip_seen_i),
      .trip_clear_o         (trip_clear),
      .interlock_seen_i     (interlock_seen_i),
      .interlock_clear_o    (interlock_clear),
      .clock_fault_i        (clock_fault_i),
      .clock_live_i         (clock_live_i),
      .ref_stale_i          (ref_stale_i),
      .enable_o             (enable),
      .fault_o              (fault)
  );

  // ===========================================================================
  // Register block contract
  // ===========================================================================

  // As in the control proof, with limit writes refused while the laser is
  // STARTING or ON. TRIP_COUNT stays at 0 or 1, which both act as one.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (32'(trip_count_i) <= 1);
    assume (32'(sample_timeout_i) <= MaxTimer);
    assume (32'(settle_i) <= MaxTimer);
    assume (32'(cmd_valid_i) + 32'(scope_write_i) + 32'(clear_global_i) + 32'(lim_write_i) +
            32'(inject_i) <= 1);
    if (cmd_valid_i) begin
      assume (32'(cmd_laser_i) < NumLasers);
      assume (cmd_code_i inside {CmdEnable, CmdDisable, CmdClear, CmdTest});
    end
    if (scope_write_i) begin
      assume (32'(scope_laser_i) < NumLasers);
      assume (scope_i != 2'd3);
    end
    if (lim_write_i) begin
      assume (32'(lim_laser_i) < NumLasers);
    end
    if (inject_i) begin
      assume (32'(inject_laser_i) < NumLasers);
    end
    if (clear_global_i) begin
      assume (global_live == '0);
    end
    for (int n = 0; n < NumLasers; n++) begin
      if (cmd_valid_i && 32'(cmd_laser_i) == n && cmd_code_i == CmdEnable) begin
        assume (state[n] != StateFault && global_latched == '0 && !held[n] && limits_ok[n]);
      end
      if (cmd_valid_i && 32'(cmd_laser_i) == n && cmd_code_i == CmdClear) begin
        assume (!trip_seen_i[n] && !parity_bad[n] && !(causes[n].group && held[n]));
      end
      if ((scope_write_i && 32'(scope_laser_i) == n) || (lim_write_i && 32'(lim_laser_i) == n)) begin
        assume (state[n] inside {StateOff, StateFault});
      end
    end
  end

  // ===========================================================================
  // Tracked samples
  // ===========================================================================

  // A good POWER sample of a laser in range is followed through the four
  // edges. Its limit is read through the host port in the cycle after the
  // port cycle, which is the value that the checker must use.
  logic                 first_q;
  laser_t               first_laser_q;
  logic [     AdcW-1:0] first_data_q;
  logic                 over;
  logic [NumLasers-1:0] over_q;
  logic [NumLasers-1:0] over_2q;
  logic [NumLasers-1:0] over_3q;

  assign host_laser = first_laser_q;
  assign over       = first_q && (first_data_q > host_limits[LimitTrip]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q       <= 1'b0;
      first_laser_q <= '0;
      first_data_q  <= '0;
      over_q        <= '0;
      over_2q       <= '0;
      over_3q       <= '0;
    end else begin
      first_q       <= sample_valid_i && !sample_error_i && sample_kind_i == KindPower &&
                       32'(sample_laser_i) < NumLasers;
      first_laser_q <= sample_laser_i;
      first_data_q  <= sample_data_i;
      for (int n = 0; n < NumLasers; n++) begin
        over_q[n] <= over && 32'(first_laser_q) == n;
      end
      over_2q <= over_q;
      over_3q <= over_2q;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  for (genvar n = 0; n < NumLasers; n++) begin : g_laser
    always_comb begin
      if (started_q && rst_ni) begin
        p_shutdown : assert (!over_3q[n] || !enable[n]);
      end
    end
  end

  // An over-limit sample of a running laser, and one that follows a limit
  // written after reset
  logic running_q;
  logic written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      written_q <= 1'b0;
    end else begin
      running_q <= enable[0];
      if (lim_write_i && lim_sel_i == LimitTrip) begin
        written_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      v_shutdown : cover (over_3q[0] && running_q);
      v_written_limit : cover (over_3q[1] && written_q && state[1] == StateFault);
    end
  end

endmodule
