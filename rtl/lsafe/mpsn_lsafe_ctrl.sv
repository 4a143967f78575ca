// =============================================================================
// mpsn_lsafe_ctrl.sv : Laser states, causes, spread and global faults
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_lsafe_ctrl
  import mpsn_lsafe_pkg::*;
#(
    parameter int unsigned NumLasers  = 16,
    parameter int unsigned AdcW       = 12,
    parameter int unsigned TickCycles = 450
) (
    input logic clk_i,
    input logic rst_ni,

    // Checker results
    input  logic                   result_valid_i,
    input  laser_t                 result_laser_i,
    input  kind_e                  result_kind_i,
    input  logic   [     AdcW-1:0] result_sample_i,
    input  logic                   result_over_power_i,
    input  logic                   result_over_current_i,
    input  logic                   result_under_power_i,
    input  logic                   result_warn_i,
    output logic   [NumLasers-1:0] on_o,

    // Register block
    input  logic                     cmd_valid_i,
    input  laser_t                   cmd_laser_i,
    input  cmd_e                     cmd_code_i,
    input  logic                     scope_write_i,
    input  laser_t                   scope_laser_i,
    input  scope_e                   scope_i,
    input  group_t                   group_i,
    input  logic                     clear_global_i,
    input  timeout_t                 sample_timeout_i,
    input  settle_t                  settle_i,
    output state_e                   state_o             [NumLasers],
    output causes_t                  causes_o            [NumLasers],
    output scope_e                   scope_o             [NumLasers],
    output group_t                   group_o             [NumLasers],
    output logic     [NumLasers-1:0] held_o,
    output globals_t                 global_o,
    output globals_t                 global_live_o,
    output logic     [NumLasers-1:0] fault_enter_o,
    output globals_t                 global_rise_o,
    output logic                     warn_valid_o,
    output laser_t                   warn_laser_o,
    output logic                     first_valid_o,
    output logic                     first_global_o,
    output laser_t                   first_laser_o,
    output cause_e                   first_cause_o,
    output logic                     first_sample_valid_o,
    output logic     [     AdcW-1:0] first_sample_o,

    // Limit store
    input logic [NumLasers-1:0] parity_bad_i,

    // Trip inputs
    input  logic [NumLasers-1:0] trip_seen_i,
    output logic [NumLasers-1:0] trip_clear_o,
    input  logic                 interlock_seen_i,
    output logic                 interlock_clear_o,

    // Clock monitor
    input logic clock_fault_i,
    input logic clock_live_i,
    input logic ref_stale_i,

    // Outputs
    output logic [NumLasers-1:0] enable_o,
    output logic                 fault_o
);

  localparam int unsigned TickW = $clog2(TickCycles);
  localparam int unsigned TreeDepth = $clog2(NumLasers);
  localparam int unsigned Leaves = 1 << TreeDepth;

  typedef logic [TickW-1:0] tick_count_t;

  localparam tick_count_t TickLast = tick_count_t'(TickCycles - 1);

  typedef struct packed {
    logic   valid;
    laser_t laser;
    cause_e cause;
  } pick_t;

  // ===========================================================================
  // Registered state
  // ===========================================================================

  state_e                  state_q [NumLasers];
  state_e                  state_d [NumLasers];
  causes_t                 causes_q[NumLasers];
  causes_t                 causes_d[NumLasers];
  scope_e                  scope_q [NumLasers];
  group_t                  group_q [NumLasers];
  settle_t                 settle_q[NumLasers];
  settle_t                 settle_d[NumLasers];
  logic    [NumLasers-1:0] armed_q;
  logic    [NumLasers-1:0] armed_d;
  logic    [NumLasers-1:0] seen_q;
  logic    [NumLasers-1:0] seen_d;
  logic    [NumLasers-1:0] running;

  // STARTING and ON are the states with bit 0 set
  always_comb begin
    for (int n = 0; n < NumLasers; n++) begin
      running[n] = state_q[n][0];
    end
  end

  // ===========================================================================
  // Command and result decode
  // ===========================================================================

  logic [NumLasers-1:0] cmd_hit;
  logic [NumLasers-1:0] result_hit;
  logic [NumLasers-1:0] power_seen;

  always_comb begin
    for (int n = 0; n < NumLasers; n++) begin
      cmd_hit[n]    = cmd_valid_i && (cmd_laser_i == laser_t'(n));
      result_hit[n] = result_valid_i && (result_laser_i == laser_t'(n));
      power_seen[n] = result_hit[n] && (result_kind_i == KindPower);
    end
  end

  // ===========================================================================
  // Global faults
  // ===========================================================================

  // CLOCK follows the synchronized reference latch one edge later, so every
  // global bit is a core flop and rises at a single edge. CLEAR_GLOBAL is
  // accepted only while no cause is live, and a live cause still wins here.
  globals_t global_q;
  globals_t global_d;
  globals_t global_rise;
  logic     global_rising;
  logic     global_latched;

  always_comb begin
    global_d.interlock = interlock_seen_i || (global_q.interlock && !clear_global_i);
    global_d.clock     = clock_fault_i;
    global_d.ref_clock = ref_stale_i || (global_q.ref_clock && !clear_global_i);
  end

  assign global_rise    = global_d & ~global_q;
  assign global_rising  = global_rise != '0;
  assign global_latched = global_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      global_q <= '0;
    end else begin
      global_q <= global_d;
    end
  end

  always_comb begin
    global_live_o.interlock = interlock_seen_i;
    global_live_o.clock     = clock_live_i;
    global_live_o.ref_clock = ref_stale_i;
  end

  assign global_o = global_q;

  // ===========================================================================
  // Settle tick and sample timeout period
  // ===========================================================================

  tick_count_t tick_q;
  logic        tick;
  timeout_t    period_q;
  logic        period_end;

  assign tick = tick_q == TickLast;

  // The period count holds the cycles that the coming edge completes, so it
  // starts at one and a SAMPLE_TIMEOUT of zero ends a period at every edge
  // like a timeout of one.
  assign period_end = period_q >= sample_timeout_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q   <= '0;
      period_q <= timeout_t'(1);
    end else begin
      tick_q   <= tick ? '0 : tick_q + 1'b1;
      period_q <= period_end ? timeout_t'(1) : period_q + 1'b1;
    end
  end

  // ===========================================================================
  // Spread by scope
  // ===========================================================================

  // The hold source flag is a flop of its own, loaded with the source rule
  // applied to the next state, so the hold starts at flops and adds only an
  // AND, an OR tree and a group select ahead of the next-state logic
  logic [NumLasers-1:0] source_q;
  logic [NumLasers-1:0] source_d;
  logic [NumLasers-1:0] array_vote;
  logic [NumLasers-1:0] group_vote [NumGroups];
  logic [NumGroups-1:0] group_held;
  logic                 array_held;
  logic [NumLasers-1:0] held;

  always_comb begin
    for (int n = 0; n < NumLasers; n++) begin
      array_vote[n] = source_q[n] && (scope_q[n] == ScopeAll);
    end
    for (int g = 0; g < NumGroups; g++) begin
      for (int n = 0; n < NumLasers; n++) begin
        group_vote[g][n] = source_q[n] && (scope_q[n] == ScopeGroup) && (group_q[n] == group_t'(g));
      end
      group_held[g] = |group_vote[g];
    end
    array_held = |array_vote;
    for (int n = 0; n < NumLasers; n++) begin
      held[n] = array_held || group_held[group_q[n]];
    end
  end

  assign held_o = held;

  // ===========================================================================
  // Causes and next state
  // ===========================================================================

  // Causes first, then the command, then the tick. ENABLE and CLEAR are
  // checked again against the hold and the global bits, which the register
  // block already refuses them on, so the enable register depends on no
  // other unit for the safety invariant.
  causes_t                 latch        [NumLasers];
  causes_t                 fresh        [NumLasers];
  logic    [NumLasers-1:0] enable_take;
  logic    [NumLasers-1:0] disable_take;
  logic    [NumLasers-1:0] clear_take;
  logic    [NumLasers-1:0] under_take;
  logic    [NumLasers-1:0] cause_any;
  logic    [NumLasers-1:0] enter;

  always_comb begin
    for (int n = 0; n < NumLasers; n++) begin
      enable_take[n]  = cmd_hit[n] && (cmd_code_i == CmdEnable) && (state_q[n] == StateOff) &&
                        !held[n] && !global_latched;
      disable_take[n] = cmd_hit[n] && (cmd_code_i == CmdDisable) && running[n];
      clear_take[n]   = cmd_hit[n] && (cmd_code_i == CmdClear) && (state_q[n] == StateFault) &&
                        !(causes_q[n].group && held[n]);

      // Latching causes
      latch[n].over_power = result_hit[n] && result_over_power_i;
      latch[n].over_current = result_hit[n] && result_over_current_i;
      latch[n].under_power = 1'b0;
      latch[n].trip = trip_seen_i[n];
      latch[n].no_sample = period_end && armed_q[n] && !seen_q[n] && running[n];
      latch[n].config_fault = parity_bad_i[n];
      latch[n].test = cmd_hit[n] && (cmd_code_i == CmdTest);
      latch[n].group = held[n] && running[n];
      latch[n].global_fault = global_rising && ((state_q[n] != StateOff) || enable_take[n]);

      // A laser that leaves ON at this edge by a command or another cause
      // takes no UNDER_POWER from the sample. The FAULT decision ORs the
      // early under-power term after the others, so that it adds no depth.
      under_take[n]        = result_hit[n] && result_under_power_i && (state_q[n] == StateOn) &&
                             !disable_take[n];
      cause_any[n] = (latch[n] != '0) || under_take[n];
      latch[n].under_power = under_take[n] && (latch[n] == '0);

      // A CLEAR at the same edge makes every latching cause new
      fresh[n] = causes_t'(latch[n] & (clear_take[n] ? '1 : ~causes_q[n]));
      enter[n] = cause_any[n] && ((state_q[n] != StateFault) || clear_take[n]);

      // State
      state_d[n] = state_q[n];
      causes_d[n] = causes_q[n];
      if (cause_any[n]) begin
        state_d[n]  = StateFault;
        causes_d[n] = causes_t'((clear_take[n] ? '0 : causes_q[n]) | latch[n]);
      end else if (enable_take[n]) begin
        state_d[n] = StateStarting;
      end else if (disable_take[n]) begin
        state_d[n] = StateOff;
      end else if (clear_take[n]) begin
        state_d[n]  = StateOff;
        causes_d[n] = '0;
      end else if (tick && (state_q[n] == StateStarting) && (settle_q[n] == '0)) begin
        state_d[n] = StateOn;
      end

      // The count matters only in STARTING, so a cause or command at a tick
      // edge need not stop the decrement, which keeps the late terms off it
      if (enable_take[n]) begin
        settle_d[n] = settle_i;
      end else if (tick && (state_q[n] == StateStarting) && (settle_q[n] != '0)) begin
        settle_d[n] = settle_q[n] - 1'b1;
      end else begin
        settle_d[n] = settle_q[n];
      end

      // FAULT with a cause and without GROUP after this edge
      if (cause_any[n]) begin
        source_d[n] = !latch[n].group && !(causes_q[n].group && !clear_take[n]);
      end else begin
        source_d[n] = source_q[n] && !clear_take[n];
      end

      // Sample timeout flags
      seen_d[n]  = (seen_q[n] && !period_end) || power_seen[n];
      armed_d[n] = running[n] && state_d[n][0] && (armed_q[n] || period_end);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < NumLasers; n++) begin
        state_q[n]  <= StateOff;
        causes_q[n] <= '0;
        settle_q[n] <= '0;
      end
      source_q <= '0;
      armed_q  <= '0;
      seen_q   <= '0;
    end else begin
      state_q  <= state_d;
      causes_q <= causes_d;
      settle_q <= settle_d;
      source_q <= source_d;
      armed_q  <= armed_d;
      seen_q   <= seen_d;
    end
  end

  // Scope and group number
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < NumLasers; n++) begin
        scope_q[n] <= ScopeSelf;
        group_q[n] <= '0;
      end
    end else if (scope_write_i) begin
      for (int n = 0; n < NumLasers; n++) begin
        if (scope_laser_i == laser_t'(n)) begin
          scope_q[n] <= scope_i;
          group_q[n] <= group_i;
        end
      end
    end
  end

  assign state_o  = state_q;
  assign causes_o = causes_q;
  assign scope_o  = scope_q;
  assign group_o  = group_q;

  // ===========================================================================
  // Enables, catcher clears and fault
  // ===========================================================================

  logic [NumLasers-1:0] on_q;
  logic [NumLasers-1:0] fault_state;
  logic                 fault_q;

  always_comb begin
    for (int n = 0; n < NumLasers; n++) begin
      enable_o[n]     = state_q[n][0];
      fault_state[n]  = state_q[n] == StateFault;
      trip_clear_o[n] = trip_seen_i[n] && causes_q[n].trip;
    end
  end

  assign interlock_clear_o = interlock_seen_i && global_q.interlock;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_q    <= '0;
      fault_q <= 1'b0;
    end else begin
      for (int n = 0; n < NumLasers; n++) begin
        on_q[n] <= state_d[n] == StateOn;
      end
      fault_q <= (fault_state != '0) || global_latched;
    end
  end

  assign on_o    = on_q;
  assign fault_o = fault_q;

  // ===========================================================================
  // Events
  // ===========================================================================

  logic     [NumLasers-1:0] fault_enter_q;
  globals_t                 global_rise_q;
  logic                     warn_valid_q;
  laser_t                   warn_laser_q;
  logic                     warn;

  assign warn = result_valid_i && result_warn_i && (result_kind_i == KindPower) &&
                ((result_hit & running) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_enter_q <= '0;
      global_rise_q <= '0;
      warn_valid_q  <= 1'b0;
      warn_laser_q  <= '0;
    end else begin
      fault_enter_q <= enter;
      global_rise_q <= global_rise;
      warn_valid_q  <= warn;
      if (warn) begin
        warn_laser_q <= result_laser_i;
      end
    end
  end

  assign fault_enter_o = fault_enter_q;
  assign global_rise_o = global_rise_q;
  assign warn_valid_o  = warn_valid_q;
  assign warn_laser_o  = warn_laser_q;

  // ===========================================================================
  // First-fault candidate
  // ===========================================================================

  // Lowest set cause bit
  function automatic cause_e lowest_cause(causes_t causes);
    cause_e code;
    code = CauseOverPower;
    for (int b = NumCauses - 1; b >= 0; b--) begin
      if (causes[b]) begin
        code = cause_e'(b);
      end
    end
    return code;
  endfunction

  // Pairwise tree, the lower laser winning each node
  function automatic pick_t pick_lowest(pick_t [Leaves-1:0] nodes);
    pick_t [Leaves-1:0] level;
    level = nodes;
    for (int width = Leaves / 2; width >= 1; width /= 2) begin
      for (int k = 0; k < width; k++) begin
        level[k] = level[2*k].valid ? level[2*k] : level[2*k+1];
      end
    end
    return level[0];
  endfunction

  // Stage 1, the latching edge
  causes_t            fresh_q  [NumLasers];
  logic    [AdcW-1:0] sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < NumLasers; n++) begin
        fresh_q[n] <= '0;
      end
      sample_q <= '0;
    end else begin
      fresh_q  <= fresh;
      sample_q <= result_sample_i;
    end
  end

  // Stage 2, the pick
  pick_t  [Leaves-1:0] leaves;
  pick_t               laser_pick;
  logic                first_valid_d;
  logic                first_global_d;
  laser_t              first_laser_d;
  cause_e              first_cause_d;
  logic                first_sample_valid_d;

  always_comb begin
    leaves = '0;
    for (int n = 0; n < NumLasers; n++) begin
      leaves[n].valid = fresh_q[n] != '0;
      leaves[n].laser = laser_t'(n);
      leaves[n].cause = lowest_cause(fresh_q[n]);
    end
  end

  assign laser_pick = pick_lowest(leaves);

  always_comb begin
    first_valid_d = global_rise_q != '0 || laser_pick.valid;
    first_global_d = global_rise_q != '0;
    first_laser_d = laser_pick.laser;
    first_cause_d = laser_pick.cause;
    first_sample_valid_d = laser_pick.valid &&
                           (laser_pick.cause inside {CauseOverPower, CauseOverCurrent, CauseUnderPower});
    if (first_global_d) begin
      first_laser_d        = '0;
      first_sample_valid_d = 1'b0;
      if (global_rise_q.interlock) begin
        first_cause_d = CauseInterlock;
      end else if (global_rise_q.clock) begin
        first_cause_d = CauseClock;
      end else begin
        first_cause_d = CauseRefClock;
      end
    end else if (!laser_pick.valid) begin
      first_laser_d = '0;
      first_cause_d = CauseOverPower;
    end
  end

  logic              first_valid_q;
  logic              first_global_q;
  laser_t            first_laser_q;
  cause_e            first_cause_q;
  logic              first_sample_valid_q;
  logic   [AdcW-1:0] first_sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q        <= 1'b0;
      first_global_q       <= 1'b0;
      first_laser_q        <= '0;
      first_cause_q        <= CauseOverPower;
      first_sample_valid_q <= 1'b0;
      first_sample_q       <= '0;
    end else begin
      first_valid_q        <= first_valid_d;
      first_global_q       <= first_global_d;
      first_laser_q        <= first_laser_d;
      first_cause_q        <= first_cause_d;
      first_sample_valid_q <= first_sample_valid_d;
      first_sample_q       <= first_sample_valid_d ? sample_q : '0;
    end
  end

  assign first_valid_o        = first_valid_q;
  assign first_global_o       = first_global_q;
  assign first_laser_o        = first_laser_q;
  assign first_cause_o        = first_cause_q;
  assign first_sample_valid_o = first_sample_valid_q;
  assign first_sample_o       = first_sample_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_INIT(c_lasers, (NumLasers >= 1) && (NumLasers <= MaxLasers))
  `MPSN_ASSERT_INIT(c_adc_width, (AdcW >= 10) && (AdcW <= SampleW))
  `MPSN_ASSERT_INIT(c_tick_cycles, (TickCycles >= 2) && (TickCycles <= 1023))

  `MPSN_ASSERT_KNOWN(a_inputs_known, {result_valid_i, cmd_valid_i, scope_write_i, clear_global_i,
                                      trip_seen_i, interlock_seen_i, clock_fault_i, clock_live_i,
                                      ref_stale_i, parity_bad_i}, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(
      a_result_known,
      result_valid_i ? {result_laser_i, result_kind_i, result_over_power_i, result_over_current_i, result_under_power_i, result_warn_i} : '0,
      clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_cmd_known, cmd_valid_i ? {cmd_laser_i, cmd_code_i} : '0, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_outputs_known, {enable_o, fault_o, held_o, first_valid_o}, clk_i, rst_ni)

  // Register block contract
  `MPSN_ASSERT(a_cmd_code,
               cmd_valid_i |-> cmd_code_i inside {CmdEnable, CmdDisable, CmdClear, CmdTest}, clk_i,
               rst_ni)
  `MPSN_ASSERT(a_clear_global_quiet, clear_global_i |-> global_live_o == '0, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Hold by the pairwise rule, as an independent form of the group OR
  logic [NumLasers-1:0] check_source;
  logic [NumLasers-1:0] check_held;

  always_comb begin
    for (int m = 0; m < NumLasers; m++) begin
      check_source[m] = (state_o[m] == StateFault) && (causes_o[m] != '0) && !causes_o[m].group;
    end
    for (int n = 0; n < NumLasers; n++) begin
      check_held[n] = 1'b0;
      for (int m = 0; m < NumLasers; m++) begin
        if (check_source[m] && ((scope_o[m] == ScopeAll) ||
                                ((scope_o[m] == ScopeGroup) && (group_o[m] == group_o[n])))) begin
          check_held[n] = 1'b1;
        end
      end
    end
  end
`endif

  `MPSN_ASSERT(a_held_rule, held_o == check_held, clk_i, rst_ni)

  for (genvar n = 0; n < NumLasers; n++) begin : g_laser_checks
    // Safety invariant
    `MPSN_ASSERT(a_enable_safe,
                 enable_o[n] |-> (state_o[n] inside {StateStarting, StateOn}) &&
                                 (causes_o[n] == '0) && (global_o == '0),
                 clk_i, rst_ni)
    `MPSN_ASSERT(
        a_source_rule,
        source_q[n] == ((state_q[n] == StateFault) && (causes_q[n] != '0) && !causes_q[n].group),
        clk_i, rst_ni)
    `MPSN_ASSERT(a_held_stays_off, held_o[n] |=> !enable_o[n], clk_i, rst_ni)
    `MPSN_ASSERT(a_fault_has_cause, (state_o[n] == StateFault) == (causes_o[n] != '0), clk_i,
                 rst_ni)

    // FAULT is left only by an accepted CLEAR
    `MPSN_ASSERT(a_fault_kept,
                 (state_o[n] == StateFault) &&
                 !(cmd_valid_i && (cmd_laser_i == laser_t'(n)) && (cmd_code_i == CmdClear))
                 |=> state_o[n] == StateFault,
                 clk_i, rst_ni)
    `MPSN_ASSERT(a_start_by_enable,
                 (state_o[n] == StateOff) &&
                 !(cmd_valid_i && (cmd_laser_i == laser_t'(n)) && (cmd_code_i == CmdEnable))
                 |=> !enable_o[n],
                 clk_i, rst_ni)

    // Bounded shutdown
    `MPSN_ASSERT(a_over_shutdown,
                 result_valid_i && (result_laser_i == laser_t'(n)) &&
                 (result_over_power_i || result_over_current_i)
                 |=> !enable_o[n] && (state_o[n] == StateFault),
                 clk_i, rst_ni)
    `MPSN_ASSERT(a_under_shutdown,
                 result_valid_i && (result_laser_i == laser_t'(n)) && result_under_power_i &&
                 (state_o[n] == StateOn)
                 |=> !enable_o[n],
                 clk_i, rst_ni)
    `MPSN_ASSERT(a_trip_shutdown, trip_seen_i[n] |=> !enable_o[n] && causes_o[n].trip, clk_i,
                 rst_ni)
    `MPSN_ASSERT(a_parity_shutdown, parity_bad_i[n] |=> !enable_o[n] && causes_o[n].config_fault,
                 clk_i, rst_ni)

    // Spread
    `MPSN_ASSERT(a_spread,
                 held_o[n] && enable_o[n] |=> (state_o[n] == StateFault) && causes_o[n].group,
                 clk_i, rst_ni)

    // Catcher clears only after the cause latched
    `MPSN_ASSERT(a_trip_clear, trip_clear_o[n] |-> trip_seen_i[n] && causes_o[n].trip, clk_i,
                 rst_ni)

    `MPSN_ASSERT(a_on_copy, on_o[n] == (state_o[n] == StateOn), clk_i, rst_ni)
  end

  `MPSN_ASSERT(a_global_shutdown, global_rise_o != '0 |-> enable_o == '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_interlock_clear, interlock_clear_o |-> interlock_seen_i && global_o.interlock,
               clk_i, rst_ni)
  `MPSN_ASSERT(a_fault_raised, (global_o != '0) || (fault_state != '0) |=> fault_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_fault_dropped, (global_o == '0) && (fault_state == '0) |=> !fault_o, clk_i, rst_ni)
  `MPSN_ASSERT(
      a_first_sample,
      first_sample_valid_o |-> first_valid_o && !first_global_o && (first_cause_o inside {CauseOverPower, CauseOverCurrent, CauseUnderPower}),
      clk_i, rst_ni)
  `MPSN_ASSERT(
      a_first_global,
      first_valid_o && first_global_o |-> first_cause_o inside {CauseInterlock, CauseClock, CauseRefClock},
      clk_i, rst_ni)

  `MPSN_COVER(v_spread, (held_o & enable_o) != '0, clk_i, rst_ni)
  `MPSN_COVER(v_clear_with_cause, (clear_take & enter) != '0, clk_i, rst_ni)
  `MPSN_COVER(v_global_first, first_valid_o && first_global_o, clk_i, rst_ni)

endmodule
