// =============================================================================
// mpsn_lsafe_ctrl_formal.sv : Laser state safety proof harness of mpsn_lsafe_ctrl
// =============================================================================

module mpsn_lsafe_ctrl_formal
  import mpsn_lsafe_pkg::*;
#(
    parameter int unsigned NumLasers  = 2,
    parameter int unsigned AdcW       = 10,
    parameter int unsigned TickCycles = 2,
    parameter int unsigned MaxTimer   = 3
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 result_valid_i,
    input laser_t               result_laser_i,
    input kind_e                result_kind_i,
    input logic [     AdcW-1:0] result_sample_i,
    input logic                 result_over_power_i,
    input logic                 result_over_current_i,
    input logic                 result_under_power_i,
    input logic                 result_warn_i,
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
    input logic [NumLasers-1:0] limits_ok_i,
    input logic [NumLasers-1:0] parity_bad_i,
    input logic [NumLasers-1:0] trip_seen_i,
    input logic                 interlock_seen_i,
    input logic                 clock_fault_i,
    input logic                 clock_live_i,
    input logic                 ref_stale_i
);

  state_e                   state        [NumLasers];
  causes_t                  causes       [NumLasers];
  scope_e                   scope        [NumLasers];
  group_t                   group        [NumLasers];
  logic     [NumLasers-1:0] on;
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

  mpsn_lsafe_ctrl #(
      .NumLasers (NumLasers),
      .AdcW      (AdcW),
      .TickCycles(TickCycles)
  ) u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .result_valid_i       (result_valid_i),
      .result_laser_i       (result_laser_i),
      .result_kind_i        (result_kind_i),
      .result_sample_i      (result_sample_i),
      .result_over_power_i  (result_over_power_i),
      .result_over_current_i(result_over_current_i),
      .result_under_power_i (result_under_power_i),
      .result_warn_i        (result_warn_i),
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
      .parity_bad_i         (parity_bad_i),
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

  // The register block passes only accepted requests, one access at a
  // time, and refuses by the registered state of the access cycle. The
  // catchers, the clock monitor and the checker flags are free. The timers
  // are kept small so that the counters stay narrow.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (32'(cmd_valid_i) + 32'(scope_write_i) + 32'(clear_global_i) <= 1);
    assume (32'(sample_timeout_i) <= MaxTimer);
    assume (32'(settle_i) <= MaxTimer);
    if (result_valid_i) begin
      assume (32'(result_laser_i) < NumLasers);
    end
    if (cmd_valid_i) begin
      assume (32'(cmd_laser_i) < NumLasers);
      assume (cmd_code_i inside {CmdEnable, CmdDisable, CmdClear, CmdTest});
    end
    if (scope_write_i) begin
      assume (32'(scope_laser_i) < NumLasers);
      assume (scope_i != 2'd3);
    end
    if (clear_global_i) begin
      assume (global_live == '0);
    end
    for (int n = 0; n < NumLasers; n++) begin
      if (cmd_valid_i && 32'(cmd_laser_i) == n && cmd_code_i == CmdEnable) begin
        assume (state[n] != StateFault && global_latched == '0 && !held[n] && limits_ok_i[n]);
      end
      if (cmd_valid_i && 32'(cmd_laser_i) == n && cmd_code_i == CmdClear) begin
        assume (!trip_seen_i[n] && !parity_bad_i[n] && !(causes[n].group && held[n]));
      end
      if (scope_write_i && 32'(scope_laser_i) == n) begin
        assume (state[n] inside {StateOff, StateFault});
      end
    end
  end

  // ===========================================================================
  // Reference hold
  // ===========================================================================

  // Hold sources and held lasers from the registered state alone
  logic [NumLasers-1:0] source;
  logic [NumLasers-1:0] group_held;
  logic                 array_held;
  logic [NumLasers-1:0] running;

  always_comb begin
    array_held = 1'b0;
    for (int s = 0; s < NumLasers; s++) begin
      source[s]  = (state[s] == StateFault) && (causes[s] != '0) && !causes[s].group;
      running[s] = state[s] inside {StateStarting, StateOn};
      if (source[s] && scope[s] == ScopeAll) begin
        array_held = 1'b1;
      end
    end
    for (int n = 0; n < NumLasers; n++) begin
      group_held[n] = 1'b0;
      for (int s = 0; s < NumLasers; s++) begin
        if (source[s] && scope[s] == ScopeGroup && group[s] == group[n]) begin
          group_held[n] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Last cycle
  // ===========================================================================

  state_e                 state_q      [NumLasers];
  logic   [NumLasers-1:0] running_q;
  logic   [NumLasers-1:0] held_q;
  logic   [NumLasers-1:0] group_held_q;
  logic                   array_held_q;
  logic   [NumLasers-1:0] clear_q;
  logic   [NumLasers-1:0] enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q    <= '0;
      held_q       <= '0;
      group_held_q <= '0;
      array_held_q <= 1'b0;
      clear_q      <= '0;
      enable_q     <= '0;
      for (int n = 0; n < NumLasers; n++) begin
        state_q[n] <= StateOff;
      end
    end else begin
      running_q    <= running;
      held_q       <= held;
      group_held_q <= group_held;
      array_held_q <= array_held;
      for (int n = 0; n < NumLasers; n++) begin
        state_q[n]  <= state[n];
        clear_q[n]  <= cmd_valid_i && 32'(cmd_laser_i) == n && cmd_code_i == CmdClear;
        enable_q[n] <= cmd_valid_i && 32'(cmd_laser_i) == n && cmd_code_i == CmdEnable;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  for (genvar n = 0; n < NumLasers; n++) begin : g_laser
    always_comb begin
      if (started_q && rst_ni) begin
        p_enable_bit : assert (enable[n] == state[n][0]);
        p_enable_clean : assert (!enable[n] || (causes[n] == '0 && global_latched == '0));
        p_held_rule : assert (held[n] == (group_held[n] || array_held));
        p_held_next : assert (!held_q[n] || !enable[n]);
        p_fault_exit :
        assert (!(state_q[n] == StateFault && state[n] != StateFault)
                || (clear_q[n] && state[n] == StateOff));
        p_start_enable :
        assert (!(state_q[n] inside {StateOff, StateFault} && running[n]) || enable_q[n]);
        p_fault_causes : assert ((state[n] == StateFault) == (causes[n] != '0));
        p_spread_group : assert (!group_held_q[n] || !running[n]);
        p_spread_all : assert (!array_held_q || !running[n]);
      end
    end
  end

  // A laser reaching ON, spreads of both scopes, an accepted CLEAR and a
  // laser running again after a cleared global fault
  logic global_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      global_seen_q <= 1'b0;
    end else if (global_latched != '0) begin
      global_seen_q <= 1'b1;
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      v_on : cover (state[0] == StateOn);
      v_spread_group : cover (group_held_q[0] && running_q[0] && causes[0].group);
      v_spread_all : cover (array_held_q && running_q[1] && causes[1].group);
      v_clear : cover (state_q[0] == StateFault && state[0] == StateOff);
      v_run_after_global : cover (global_seen_q && global_latched == '0 && enable[1]);
    end
  end

endmodule
