// =============================================================================
// mpsn_lsafe_chain_props_tb.sv : Over-limit shutdown property as concurrent SVA
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_lsafe_chain_props_harness
  import mpsn_lsafe_pkg::*;
#(
    parameter int unsigned NumLasers  = 4,
    parameter int unsigned AdcW       = 10,
    parameter int unsigned TickCycles = 4,
    parameter int unsigned Cycles     = 150000
) (
    input  logic clk_i,
    output logic done_o,
    output logic ok_o
);

  localparam logic [AdcW-1:0] LowLimit  = AdcW'(1 << (AdcW - 4));
  localparam logic [AdcW-1:0] WarnLimit = AdcW'(3 << (AdcW - 2));
  localparam logic [AdcW-1:0] TripLimit = AdcW'(7 << (AdcW - 3));

  logic                     rst_n;
  logic                     sample_valid;
  laser_t                   sample_laser;
  kind_e                    sample_kind;
  logic     [     AdcW-1:0] sample_data;
  logic                     sample_error;
  run_t                     trip_count;
  run_t                     low_count;
  logic                     lim_write;
  laser_t                   lim_laser;
  limit_e                   lim_sel;
  logic     [     AdcW-1:0] lim_value;
  logic                     inject;
  laser_t                   inject_laser;
  limit_e                   inject_sel;
  logic                     cmd_valid;
  laser_t                   cmd_laser;
  cmd_e                     cmd_code;
  logic                     clear_global;
  timeout_t                 sample_timeout;
  settle_t                  settle;
  logic     [NumLasers-1:0] trip_seen;
  logic                     interlock_seen;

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
      .rst_ni        (rst_n),
      .write_i       (lim_write),
      .write_laser_i (lim_laser),
      .write_sel_i   (lim_sel),
      .write_value_i (lim_value),
      .inject_i      (inject),
      .inject_laser_i(inject_laser),
      .inject_sel_i  (inject_sel),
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
      .rst_ni               (rst_n),
      .sample_valid_i       (sample_valid),
      .sample_laser_i       (sample_laser),
      .sample_kind_i        (sample_kind),
      .sample_data_i        (sample_data),
      .sample_error_i       (sample_error),
      .check_laser_o        (check_laser),
      .check_limits_i       (check_limits),
      .trip_count_i         (trip_count),
      .low_count_i          (low_count),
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
      .scope_write_i        (1'b0),
      .scope_laser_i        ('0),
      .scope_i              (ScopeSelf),
      .group_i              ('0),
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
      .clock_fault_i        (1'b0),
      .clock_live_i         (1'b0),
      .ref_stale_i          (1'b0),
      .enable_o             (enable),
      .fault_o              (fault)
  );

  // ===========================================================================
  // Tracked samples
  // ===========================================================================

  // A good POWER sample of a laser in range, compared in the cycle after
  // its port cycle with the limit then stored, read through the host port
  logic                 first_q;
  laser_t               first_laser_q;
  logic [     AdcW-1:0] first_data_q;
  logic [NumLasers-1:0] over;

  assign host_laser = first_laser_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      first_q       <= 1'b0;
      first_laser_q <= '0;
      first_data_q  <= '0;
    end else begin
      first_q       <= sample_valid && !sample_error && sample_kind == KindPower &&
                       32'(sample_laser) < NumLasers;
      first_laser_q <= sample_laser;
      first_data_q  <= sample_data;
    end
  end

  always_comb begin
    for (int n = 0; n < NumLasers; n++) begin
      over[n] = first_q && (32'(first_laser_q) == n) && (first_data_q > host_limits[LimitTrip]);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  for (genvar n = 0; n < NumLasers; n++) begin : g_laser
    `MPSN_ASSERT(p_shutdown, over[n] |-> ##3 !enable[n], clk_i, rst_n)
  end

  // Over-limit samples of a laser enabled in the cycle after the port cycle
  int unsigned attempts;
  int unsigned over_samples;
  logic        rst_q;

  always @(posedge clk_i) begin
    rst_q <= rst_n;
    if (rst_n && rst_q) begin
      for (int n = 0; n < NumLasers; n++) begin
        attempts += 32'(over[n] && enable[n]);
        over_samples += 32'(over[n]);
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Limits are written at random while a laser is OFF or in FAULT, mostly
  // to consistent values. Samples come in every cycle at random, mostly
  // between POWER_LOW and POWER_WARN, so that lasers stay up for a while.
  int unsigned trip_left[NumLasers];
  int unsigned ons;

  function automatic logic chance(int unsigned per_mille);
    return $urandom_range(999) < per_mille;
  endfunction

  function automatic logic [AdcW-1:0] limit_value(limit_e sel);
    if (chance(30)) begin
      return AdcW'($urandom);
    end
    case (sel)
      LimitTrip: return TripLimit + AdcW'($urandom_range(3));
      LimitWarn: return WarnLimit;
      LimitLow:  return LowLimit;
      default:   return '1;
    endcase
  endfunction

  task automatic drive_samples();
    int unsigned pick;
    pick         = $urandom_range(999);
    sample_valid = chance(900);
    sample_laser = laser_t'($urandom_range(NumLasers - 1));
    if (chance(20)) begin
      sample_laser = laser_t'($urandom_range(MaxLasers - 1));
    end
    sample_kind  = kind_e'(chance(200));
    sample_error = chance(10);
    if (pick < 15) begin
      sample_data = AdcW'($urandom_range(2 ** AdcW - 1, 32'(TripLimit)));
    end else if (pick < 40) begin
      sample_data = AdcW'($urandom_range(32'(LowLimit)));
    end else begin
      sample_data = AdcW'($urandom_range(32'(WarnLimit), 32'(LowLimit) + 1));
    end
  endtask

  task automatic drive_requests();
    int unsigned laser;
    int unsigned pick;
    lim_write    = 1'b0;
    inject       = 1'b0;
    cmd_valid    = 1'b0;
    clear_global = 1'b0;
    laser        = $urandom_range(NumLasers - 1);
    pick         = $urandom_range(99);
    if (!chance(300)) begin
      return;
    end
    if (pick < 30) begin
      lim_laser = laser_t'(laser);
      lim_sel   = limit_e'($urandom_range(3));
      lim_value = limit_value(lim_sel);
      lim_write = state[laser] inside {StateOff, StateFault};
    end else if (pick < 32) begin
      inject_laser = laser_t'(laser);
      inject_sel   = limit_e'($urandom_range(3));
      inject       = 1'b1;
    end else if (pick < 97) begin
      cmd_laser = laser_t'(laser);
      if (pick < 60) begin
        cmd_code  = CmdEnable;
        cmd_valid = state[laser] != StateFault && global_latched == '0 && !held[laser] &&
            limits_ok[laser];
      end else if (pick < 65) begin
        cmd_code  = CmdDisable;
        cmd_valid = 1'b1;
      end else if (pick < 95) begin
        cmd_code  = CmdClear;
        cmd_valid = !trip_seen[laser] && !parity_bad[laser] && !(causes[laser].group && held[laser]);
      end else begin
        cmd_code  = CmdTest;
        cmd_valid = 1'b1;
      end
    end else begin
      clear_global = global_live == '0;
    end
  endtask

  task automatic drive_faults();
    for (int n = 0; n < NumLasers; n++) begin
      if (trip_left[n] == 0 && chance(1)) begin
        trip_left[n] = $urandom_range(8, 1);
      end
      trip_seen[n] = trip_left[n] != 0;
      trip_left[n] -= 32'(trip_left[n] != 0);
    end
    interlock_seen = chance(1);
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
    attempts       = 0;
    over_samples   = 0;
    ons            = 0;
    trip_count     = run_t'(1);
    low_count      = run_t'(4);
    sample_timeout = timeout_t'(60);
    settle         = settle_t'(2);
    lim_write      = 1'b0;
    lim_laser      = '0;
    lim_sel        = LimitTrip;
    lim_value      = '0;
    inject         = 1'b0;
    inject_laser   = '0;
    inject_sel     = LimitTrip;
    cmd_valid      = 1'b0;
    cmd_laser      = '0;
    cmd_code       = CmdNone;
    clear_global   = 1'b0;
    for (int n = 0; n < NumLasers; n++) begin
      trip_left[n] = 0;
    end
    drive_samples();
    drive_faults();
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      if (chance(2)) begin
        trip_count = run_t'($urandom_range(1));
        low_count  = run_t'($urandom_range(6));
        settle     = settle_t'($urandom_range(4));
      end
      rst_n = !chance(1) || !rst_n;
      drive_samples();
      drive_faults();

      // The live global causes follow the fault inputs within the cycle
      #0.01;
      drive_requests();
    end

    $display("chain props, %0d lasers: %0d over-limit samples, %0d of an enabled laser, %0d laser cycles in ON",
             NumLasers, over_samples, attempts, ons);
    ok_o   = (attempts > 0) && (ons > 0);
    done_o = 1'b1;
  end

endmodule

module mpsn_lsafe_chain_props_tb;

  logic       clk;
  logic [1:0] done;
  logic [1:0] ok;

  initial begin
    clk = 1'b0;
    forever #1.111 clk = !clk;
  end

  mpsn_lsafe_chain_props_harness #(
      .NumLasers(4)
  ) u_four (
      .clk_i (clk),
      .done_o(done[0]),
      .ok_o  (ok[0])
  );

  mpsn_lsafe_chain_props_harness #(
      .NumLasers(1),
      .AdcW     (16)
  ) u_one (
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
      $display("no over-limit sample of an enabled laser, or no laser reached ON");
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
