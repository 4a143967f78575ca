// =============================================================================
// mpsn_lsafe_ctrl_props_tb.sv : Laser state safety properties as concurrent SVA
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_lsafe_ctrl_props_harness
  import mpsn_lsafe_pkg::*;
#(
    parameter int unsigned NumLasers  = 4,
    parameter int unsigned AdcW       = 12,
    parameter int unsigned TickCycles = 4,
    parameter int unsigned Cycles     = 150000
) (
    input  logic clk_i,
    output logic done_o,
    output logic ok_o
);

  localparam int unsigned NumProps = 9;

  logic                     rst_n;
  logic                     result_valid;
  laser_t                   result_laser;
  kind_e                    result_kind;
  logic     [     AdcW-1:0] result_sample;
  logic                     result_over_power;
  logic                     result_over_current;
  logic                     result_under_power;
  logic                     result_warn;
  logic     [NumLasers-1:0] on;
  logic                     cmd_valid;
  laser_t                   cmd_laser;
  cmd_e                     cmd_code;
  logic                     scope_write;
  laser_t                   scope_laser;
  scope_e                   scope_value;
  group_t                   group_value;
  logic                     clear_global;
  timeout_t                 sample_timeout;
  settle_t                  settle;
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
  logic     [NumLasers-1:0] limits_ok;
  logic     [NumLasers-1:0] parity_bad;
  logic     [NumLasers-1:0] trip_seen;
  logic     [NumLasers-1:0] trip_clear;
  logic                     interlock_seen;
  logic                     interlock_clear;
  logic                     clock_fault;
  logic                     clock_live;
  logic                     ref_stale;
  logic     [NumLasers-1:0] enable;
  logic                     fault;

  mpsn_lsafe_ctrl #(
      .NumLasers (NumLasers),
      .AdcW      (AdcW),
      .TickCycles(TickCycles)
  ) u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .result_valid_i       (result_valid),
      .result_laser_i       (result_laser),
      .result_kind_i        (result_kind),
      .result_sample_i      (result_sample),
      .result_over_power_i  (result_over_power),
      .result_over_current_i(result_over_current),
      .result_under_power_i (result_under_power),
      .result_warn_i        (result_warn),
      .on_o                 (on),
      .cmd_valid_i          (cmd_valid),
      .cmd_laser_i          (cmd_laser),
      .cmd_code_i           (cmd_code),
      .scope_write_i        (scope_write),
      .scope_laser_i        (scope_laser),
      .scope_i              (scope_value),
      .group_i              (group_value),
      .clear_global_i       (clear_global),
      .sample_timeout_i     (sample_timeout),
      .settle_i             (settle),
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
      .trip_seen_i          (trip_seen),
      .trip_clear_o         (trip_clear),
      .interlock_seen_i     (interlock_seen),
      .interlock_clear_o    (interlock_clear),
      .clock_fault_i        (clock_fault),
      .clock_live_i         (clock_live),
      .ref_stale_i          (ref_stale),
      .enable_o             (enable),
      .fault_o              (fault)
  );

  // ===========================================================================
  // Reference hold
  // ===========================================================================

  logic [NumLasers-1:0] source;
  logic [NumLasers-1:0] group_held;
  logic                 array_held;
  logic [NumLasers-1:0] running;
  logic [NumLasers-1:0] clear_now;
  logic [NumLasers-1:0] enable_now;

  always_comb begin
    array_held = 1'b0;
    for (int s = 0; s < NumLasers; s++) begin
      source[s]    = (state[s] == StateFault) && (causes[s] != '0) && !causes[s].group;
      running[s]   = state[s] inside {StateStarting, StateOn};
      clear_now[s] = cmd_valid && (32'(cmd_laser) == s) && (cmd_code == CmdClear);
      enable_now[s] = cmd_valid && (32'(cmd_laser) == s) && (cmd_code == CmdEnable);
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
  // Properties
  // ===========================================================================

  // Attempts whose antecedent held, by property
  int unsigned attempts[NumProps];
  string       names   [NumProps] = '{
      "p_enable_bit",
      "p_enable_clean",
      "p_held_rule",
      "p_held_next",
      "p_fault_exit",
      "p_spread_group",
      "p_spread_all",
      "p_start_enable",
      "p_fault_causes"
  };

  for (genvar n = 0; n < NumLasers; n++) begin : g_laser
    `MPSN_ASSERT(p_enable_bit, enable[n] == state[n][0], clk_i, rst_n)
    `MPSN_ASSERT(p_enable_clean, enable[n] |-> causes[n] == '0 && global_latched == '0, clk_i,
                 rst_n)
    `MPSN_ASSERT(p_held_rule, held[n] == (group_held[n] || array_held), clk_i, rst_n)
    `MPSN_ASSERT(p_held_next, held[n] |=> !enable[n], clk_i, rst_n)
    `MPSN_ASSERT(p_fault_exit,
                 state[n] == StateFault |=>
                 state[n] == StateFault || (state[n] == StateOff && $past(clear_now[n])), clk_i,
                 rst_n)
    `MPSN_ASSERT(p_start_enable, !running[n] && !enable_now[n] |=> !running[n], clk_i, rst_n)
    `MPSN_ASSERT(p_fault_causes, (state[n] == StateFault) == (causes[n] != '0), clk_i, rst_n)
    `MPSN_ASSERT(p_spread_group, group_held[n] |=> !running[n], clk_i, rst_n)
    `MPSN_ASSERT(p_spread_all, array_held |=> !running[n], clk_i, rst_n)
  end

  // Counted as the macros sample them, so a reset cycle counts nowhere
  logic rst_q;

  always @(posedge clk_i) begin
    rst_q <= rst_n;
    if (rst_n && rst_q) begin
      for (int n = 0; n < NumLasers; n++) begin
        attempts[0] += 32'(enable[n]);
        attempts[1] += 32'(enable[n]);
        attempts[2] += 32'(held[n]);
        attempts[3] += 32'(held[n] && state[n] != StateFault);
        attempts[4] += 32'(state[n] == StateFault && clear_now[n]);
        attempts[5] += 32'(group_held[n] && running[n]);
        attempts[6] += 32'(array_held && running[n]);
        attempts[7] += 32'(!running[n] && !enable_now[n]);
        attempts[8] += 32'(state[n] == StateFault);
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Every request obeys the refusals of the register block, decided from the
  // registered state of its cycle. Trip, interlock and clock faults come in
  // bursts of random length.
  int unsigned trip_left     [NumLasers];
  int unsigned interlock_left;
  int unsigned clock_left;
  int unsigned stale_left;
  int unsigned ons;

  function automatic logic chance(int unsigned per_mille);
    return $urandom_range(999) < per_mille;
  endfunction

  task automatic drive_requests();
    int unsigned laser;
    int unsigned pick;
    cmd_valid    = 1'b0;
    scope_write  = 1'b0;
    clear_global = 1'b0;
    cmd_laser    = '0;
    cmd_code     = CmdNone;
    laser        = $urandom_range(NumLasers - 1);
    pick         = $urandom_range(99);
    if (!chance(400)) begin
      return;
    end
    if (pick < 75) begin
      cmd_laser = laser_t'(laser);
      if (pick < 35) begin
        cmd_code  = CmdEnable;
        cmd_valid = state[laser] != StateFault && global_latched == '0 && !held[laser] &&
            limits_ok[laser];
      end else if (pick < 45) begin
        cmd_code  = CmdDisable;
        cmd_valid = 1'b1;
      end else if (pick < 70) begin
        cmd_code  = CmdClear;
        cmd_valid = !trip_seen[laser] && !parity_bad[laser] && !(causes[laser].group && held[laser]);
      end else begin
        cmd_code  = CmdTest;
        cmd_valid = chance(300);
      end
    end else if (pick < 90) begin
      scope_laser = laser_t'(laser);
      scope_value = scope_e'($urandom_range(2));
      group_value = group_t'($urandom_range(1));
      scope_write = state[laser] inside {StateOff, StateFault};
    end else begin
      clear_global = global_live == '0;
    end
  endtask

  task automatic drive_faults();
    for (int n = 0; n < NumLasers; n++) begin
      if (trip_left[n] == 0 && chance(2)) begin
        trip_left[n] = $urandom_range(12, 1);
      end
      trip_seen[n] = trip_left[n] != 0;
      if (trip_left[n] != 0) begin
        trip_left[n]--;
      end
      parity_bad[n] = chance(2);
      limits_ok[n]  = !chance(50);
    end
    if (interlock_left == 0 && chance(1)) begin
      interlock_left = $urandom_range(20, 1);
    end
    if (clock_left == 0 && chance(1)) begin
      clock_left = $urandom_range(30, 1);
    end
    if (stale_left == 0 && chance(1)) begin
      stale_left = $urandom_range(10, 1);
    end
    interlock_seen = interlock_left != 0;
    clock_live     = clock_left > 4;
    clock_fault    = clock_left != 0;
    ref_stale      = stale_left != 0;
    interlock_left -= 32'(interlock_left != 0);
    clock_left     -= 32'(clock_left != 0);
    stale_left     -= 32'(stale_left != 0);
  endtask

  task automatic drive_results();
    result_valid        = chance(400);
    result_laser        = laser_t'($urandom_range(NumLasers - 1));
    result_kind         = kind_e'($urandom_range(1));
    result_sample       = AdcW'($urandom);
    result_over_power   = result_valid && chance(8);
    result_over_current = result_valid && chance(5);
    result_under_power  = result_valid && chance(10);
    result_warn         = result_valid && chance(50);
  endtask

  always @(posedge clk_i) begin
    for (int n = 0; n < NumLasers; n++) begin
      if (rst_n && state[n] == StateOn) begin
        ons++;
      end
    end
  end

  initial begin
    done_o         = 1'b0;
    ok_o           = 1'b0;
    rst_n          = 1'b0;
    ons            = 0;
    interlock_left = 0;
    clock_left     = 0;
    stale_left     = 0;
    sample_timeout = timeout_t'(200);
    settle         = settle_t'(2);
    scope_laser    = '0;
    scope_value    = ScopeSelf;
    group_value    = '0;
    for (int p = 0; p < NumProps; p++) begin
      attempts[p] = 0;
    end
    for (int n = 0; n < NumLasers; n++) begin
      trip_left[n] = 0;
    end
    cmd_valid      = 1'b0;
    cmd_laser      = '0;
    cmd_code       = CmdNone;
    scope_write    = 1'b0;
    clear_global   = 1'b0;
    drive_faults();
    drive_results();
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      if (chance(1)) begin
        sample_timeout = timeout_t'($urandom_range(400, 20));
        settle         = settle_t'($urandom_range(5));
      end
      if (chance(1) && rst_n) begin
        rst_n = 1'b0;
      end else begin
        rst_n = 1'b1;
      end
      drive_faults();
      drive_results();

      // The live global causes follow the fault inputs within the cycle
      #0.01;
      drive_requests();
    end

    $display("ctrl props, %0d lasers: %0d laser cycles in ON", NumLasers, ons);
    ok_o = ons > 0;
    for (int p = 0; p < NumProps; p++) begin
      $display("  %s: %0d attempts with the antecedent true", names[p], attempts[p]);
      if (attempts[p] == 0) begin
        ok_o = 1'b0;
      end
    end
    done_o = 1'b1;
  end

endmodule

module mpsn_lsafe_ctrl_props_tb;

  logic       clk;
  logic [1:0] done;
  logic [1:0] ok;

  initial begin
    clk = 1'b0;
    forever #1.111 clk = !clk;
  end

  mpsn_lsafe_ctrl_props_harness #(
      .NumLasers(4)
  ) u_four (
      .clk_i (clk),
      .done_o(done[0]),
      .ok_o  (ok[0])
  );

  mpsn_lsafe_ctrl_props_harness #(
      .NumLasers (2),
      .TickCycles(2)
  ) u_two (
      .clk_i (clk),
      .done_o(done[1]),
      .ok_o  (ok[1])
  );

  // Cycle watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    wait (&done);
    if (&ok) begin
      $display("TEST PASSED");
    end else begin
      $display("a property was never attempted with its antecedent true, or no laser reached ON");
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
