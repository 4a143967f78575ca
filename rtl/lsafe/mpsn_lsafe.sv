// =============================================================================
// mpsn_lsafe.sv : Laser-array safety monitor top
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_lsafe
  import mpsn_lsafe_pkg::*;
#(
    parameter int unsigned NumLasers  = 16,
    parameter int unsigned AdcW       = 12,
    parameter int unsigned TickCycles = 450
) (
    input  logic                   clk_i,
    input  logic                   ref_clk_i,
    input  logic                   rst_ni,
    input  logic   [ ApbAddrW-1:0] paddr_i,
    input  logic                   psel_i,
    input  logic                   penable_i,
    input  logic                   pwrite_i,
    input  word_t                  pwdata_i,
    input  logic   [          3:0] pstrb_i,
    input  logic   [          2:0] pprot_i,
    output word_t                  prdata_o,
    output logic                   pready_o,
    output logic                   pslverr_o,
    input  logic                   sample_valid_i,
    input  laser_t                 sample_laser_i,
    input  logic                   sample_kind_i,
    input  logic   [     AdcW-1:0] sample_data_i,
    input  logic                   sample_error_i,
    input  logic   [NumLasers-1:0] trip_ni,
    input  logic                   interlock_ok_i,
    output logic   [NumLasers-1:0] laser_en_o,
    output logic                   fault_o,
    output logic                   irq_o
);

  // ===========================================================================
  // Reset synchronizers
  // ===========================================================================

  logic rst_n;
  logic ref_rst_n;

  mpsn_rst_sync #(
      .Stages(3)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  mpsn_rst_sync #(
      .Stages(3)
  ) u_ref_rst_sync (
      .clk_i (ref_clk_i),
      .rst_ni(rst_ni),
      .rst_no(ref_rst_n)
  );

  // ===========================================================================
  // Unit signals
  // ===========================================================================

  // Registers
  run_t                       trip_count;
  run_t                       low_count;
  timeout_t                   sample_timeout;
  settle_t                    settle;
  limit_cnt_t                 ref_limit;
  limit_cnt_t                 clk_limit;
  logic                       clk_limit_write;
  logic                       lim_write;
  laser_t                     lim_laser;
  limit_e                     lim_sel;
  logic       [     AdcW-1:0] lim_value;
  logic                       inject;
  laser_t                     inject_laser;
  limit_e                     inject_sel;
  laser_t                     host_laser;
  logic                       cmd_valid;
  laser_t                     cmd_laser;
  cmd_e                       cmd_code;
  logic                       scope_write;
  laser_t                     scope_laser;
  scope_e                     scope_value;
  group_t                     group_value;
  logic                       clear_global;

  // Limit store
  logic       [     AdcW-1:0] host_limits         [NumLimits];
  logic       [     AdcW-1:0] check_limits        [NumLimits];
  logic       [NumLasers-1:0] limits_ok;
  logic       [NumLasers-1:0] parity_bad;

  // Checker
  laser_t                     check_laser;
  logic                       result_valid;
  laser_t                     result_laser;
  kind_e                      result_kind;
  logic       [     AdcW-1:0] result_sample;
  logic                       result_over_power;
  logic                       result_over_current;
  logic                       result_under_power;
  logic                       result_warn;
  logic       [     AdcW-1:0] last_power          [NumLasers];
  logic       [     AdcW-1:0] last_current        [NumLasers];
  logic                       error_sample;
  logic                       drop_sample;

  // Laser control
  logic       [NumLasers-1:0] on;
  state_e                     state               [NumLasers];
  causes_t                    causes              [NumLasers];
  scope_e                     laser_scope         [NumLasers];
  group_t                     laser_group         [NumLasers];
  logic       [NumLasers-1:0] held;
  globals_t                   global_fault;
  globals_t                   global_live;
  logic       [NumLasers-1:0] fault_enter;
  globals_t                   global_rise;
  logic                       warn_valid;
  laser_t                     warn_laser;
  logic                       first_valid;
  logic                       first_global;
  laser_t                     first_laser;
  cause_e                     first_cause;
  logic                       first_sample_valid;
  logic       [     AdcW-1:0] first_sample;
  logic       [NumLasers-1:0] trip_clear;
  logic                       interlock_clear;
  logic       [NumLasers-1:0] enable;
  logic                       fault_core;

  // Trip inputs
  logic       [NumLasers-1:0] trip_caught;
  logic                       interlock_caught;
  logic       [NumLasers-1:0] trip_seen;
  logic                       interlock_seen;

  // Clock monitor
  logic                       ref_stale;
  logic                       clock_fault;
  logic                       clock_live;
  logic                       clock_ok;

  // ===========================================================================
  // Register block
  // ===========================================================================

  mpsn_lsafe_regs #(
      .NumLasers(NumLasers),
      .AdcW     (AdcW)
  ) u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .paddr_i             (paddr_i),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .prdata_o            (prdata_o),
      .pready_o            (pready_o),
      .pslverr_o           (pslverr_o),
      .trip_count_o        (trip_count),
      .low_count_o         (low_count),
      .sample_timeout_o    (sample_timeout),
      .settle_o            (settle),
      .ref_limit_o         (ref_limit),
      .clk_limit_o         (clk_limit),
      .clk_limit_write_o   (clk_limit_write),
      .lim_write_o         (lim_write),
      .lim_laser_o         (lim_laser),
      .lim_sel_o           (lim_sel),
      .lim_value_o         (lim_value),
      .inject_o            (inject),
      .inject_laser_o      (inject_laser),
      .inject_sel_o        (inject_sel),
      .host_laser_o        (host_laser),
      .host_limits_i       (host_limits),
      .limits_ok_i         (limits_ok),
      .parity_bad_i        (parity_bad),
      .cmd_valid_o         (cmd_valid),
      .cmd_laser_o         (cmd_laser),
      .cmd_code_o          (cmd_code),
      .scope_write_o       (scope_write),
      .scope_laser_o       (scope_laser),
      .scope_o             (scope_value),
      .group_o             (group_value),
      .clear_global_o      (clear_global),
      .state_i             (state),
      .causes_i            (causes),
      .scope_i             (laser_scope),
      .group_i             (laser_group),
      .held_i              (held),
      .trip_live_i         (trip_seen),
      .global_i            (global_fault),
      .global_live_i       (global_live),
      .fault_enter_i       (fault_enter),
      .global_rise_i       (global_rise),
      .warn_valid_i        (warn_valid),
      .warn_laser_i        (warn_laser),
      .first_valid_i       (first_valid),
      .first_global_i      (first_global),
      .first_laser_i       (first_laser),
      .first_cause_i       (first_cause),
      .first_sample_valid_i(first_sample_valid),
      .first_sample_i      (first_sample),
      .last_power_i        (last_power),
      .last_current_i      (last_current),
      .error_sample_i      (error_sample),
      .drop_sample_i       (drop_sample),
      .irq_o               (irq_o)
  );

  // ===========================================================================
  // Limit store
  // ===========================================================================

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

  // ===========================================================================
  // Checker
  // ===========================================================================

  mpsn_lsafe_check #(
      .NumLasers(NumLasers),
      .AdcW     (AdcW)
  ) u_check (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .sample_valid_i       (sample_valid_i),
      .sample_laser_i       (sample_laser_i),
      .sample_kind_i        (kind_e'(sample_kind_i)),
      .sample_data_i        (sample_data_i),
      .sample_error_i       (sample_error_i),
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

  // ===========================================================================
  // Laser control
  // ===========================================================================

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
      .scope_write_i        (scope_write),
      .scope_laser_i        (scope_laser),
      .scope_i              (scope_value),
      .group_i              (group_value),
      .clear_global_i       (clear_global),
      .sample_timeout_i     (sample_timeout),
      .settle_i             (settle),
      .state_o              (state),
      .causes_o             (causes),
      .scope_o              (laser_scope),
      .group_o              (laser_group),
      .held_o               (held),
      .global_o             (global_fault),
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
      .fault_o              (fault_core)
  );

  // ===========================================================================
  // Trip inputs
  // ===========================================================================

  mpsn_lsafe_trip #(
      .NumLasers(NumLasers)
  ) u_trip (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .trip_ni           (trip_ni),
      .interlock_ok_i    (interlock_ok_i),
      .trip_clear_i      (trip_clear),
      .interlock_clear_i (interlock_clear),
      .trip_caught_o     (trip_caught),
      .interlock_caught_o(interlock_caught),
      .trip_seen_o       (trip_seen),
      .interlock_seen_o  (interlock_seen)
  );

  // ===========================================================================
  // Clock monitor
  // ===========================================================================

  mpsn_lsafe_clkmon u_clkmon (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .ref_clk_i        (ref_clk_i),
      .ref_rst_ni       (ref_rst_n),
      .ref_limit_i      (ref_limit),
      .clk_limit_i      (clk_limit),
      .clk_limit_write_i(clk_limit_write),
      .clear_clock_i    (clear_global),
      .ref_stale_o      (ref_stale),
      .clock_fault_o    (clock_fault),
      .clock_live_o     (clock_live),
      .clock_ok_o       (clock_ok)
  );

  // ===========================================================================
  // Output gates
  // ===========================================================================

  // Catchers and the CLOCK latch reach the pins through these cells alone,
  // so a trip or a stopped clk_i needs no clock edge to turn a laser off
  for (genvar laser = 0; laser < NumLasers; laser++) begin : g_laser
    mpsn_safe_gate #(
        .Inputs(4)
    ) u_gate (
        .ok_i({enable[laser], !trip_caught[laser], !interlock_caught, clock_ok}),
        .ok_o(laser_en_o[laser])
    );
  end

  logic fault_clear;

  mpsn_safe_gate #(
      .Inputs(2)
  ) u_fault_gate (
      .ok_i({!fault_core, clock_ok}),
      .ok_o(fault_clear)
  );

  assign fault_o = !fault_clear;

  logic unused_prot;

  assign unused_prot = ^pprot_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_INIT(c_num_lasers, NumLasers >= 1 && NumLasers <= MaxLasers)
  `MPSN_ASSERT_INIT(c_adc_width, AdcW >= 10 && AdcW <= SampleW)
  `MPSN_ASSERT_INIT(c_tick_cycles, TickCycles >= 2 && TickCycles <= 1023)

  `MPSN_ASSERT_KNOWN(a_laser_en_known, laser_en_o, clk_i, rst_n)
  `MPSN_ASSERT_KNOWN(a_fault_known, fault_o, clk_i, rst_n)
  `MPSN_ASSERT(a_enable_safe, (laser_en_o & (trip_caught | {NumLasers{interlock_caught}})) == '0,
               clk_i, rst_n)

endmodule
