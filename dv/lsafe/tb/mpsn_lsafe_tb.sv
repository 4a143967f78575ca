// =============================================================================
// mpsn_lsafe_tb.sv : Laser safety monitor top-level testbench
// =============================================================================

module mpsn_lsafe_tb #(
  parameter int NumLasers  = 16,
  parameter int AdcW       = 12,
  parameter int TickCycles = 16
);

  timeunit 1ns;
  timeprecision 1ps;

  import mpsn_lsafe_pkg::*;

  localparam int AdcMax = (1 << AdcW) - 1;

  // ===========================================================================
  // Block ports
  // ===========================================================================

  logic                 clk_i;
  logic                 ref_clk_i;
  logic                 rst_ni;
  logic [ApbAddrW-1:0]  paddr_i;
  logic                 psel_i;
  logic                 penable_i;
  logic                 pwrite_i;
  logic [DataW-1:0]     pwdata_i;
  logic [3:0]           pstrb_i;
  logic [2:0]           pprot_i;
  logic [DataW-1:0]     prdata_o;
  logic                 pready_o;
  logic                 pslverr_o;
  logic                 sample_valid_i;
  logic [LaserW-1:0]    sample_laser_i;
  logic                 sample_kind_i;
  logic [AdcW-1:0]      sample_data_i;
  logic                 sample_error_i;
  logic [NumLasers-1:0] trip_ni;
  logic                 interlock_ok_i;
  logic [NumLasers-1:0] laser_en_o;
  logic                 fault_o;
  logic                 irq_o;

  // ===========================================================================
  // Clocks and cycle count
  // ===========================================================================

  // The edge that closes cycle x reads cycle == x
  longint cycle = 0;

  real clk_period = 2.222;
  real ref_period = 8.888;
  bit  clk_run    = 1'b1;
  bit  ref_run    = 1'b1;
  real ref_phase  = 0.9;

  initial begin
    clk_i = 1'b0;
    forever begin
      if (!clk_run) wait (clk_run);
      #(clk_period / 2.0) clk_i = 1'b1;
      #(clk_period / 2.0) clk_i = 1'b0;
    end
  end

  initial begin
    ref_clk_i = 1'b0;
    #(ref_phase);
    forever begin
      if (!ref_run) wait (ref_run);
      #(ref_period / 2.0) ref_clk_i = 1'b1;
      #(ref_period / 2.0) ref_clk_i = 1'b0;
    end
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Block and scoreboard
  // ===========================================================================

  mpsn_lsafe #(
    .NumLasers (NumLasers),
    .AdcW      (AdcW),
    .TickCycles(TickCycles)
  ) u_dut (
    .clk_i         (clk_i),
    .ref_clk_i     (ref_clk_i),
    .rst_ni        (rst_ni),
    .paddr_i       (paddr_i),
    .psel_i        (psel_i),
    .penable_i     (penable_i),
    .pwrite_i      (pwrite_i),
    .pwdata_i      (pwdata_i),
    .pstrb_i       (pstrb_i),
    .pprot_i       (pprot_i),
    .prdata_o      (prdata_o),
    .pready_o      (pready_o),
    .pslverr_o     (pslverr_o),
    .sample_valid_i(sample_valid_i),
    .sample_laser_i(sample_laser_i),
    .sample_kind_i (sample_kind_i),
    .sample_data_i (sample_data_i),
    .sample_error_i(sample_error_i),
    .trip_ni       (trip_ni),
    .interlock_ok_i(interlock_ok_i),
    .laser_en_o    (laser_en_o),
    .fault_o       (fault_o),
    .irq_o         (irq_o)
  );

  mpsn_lsafe_sb #(
    .NumLasers (NumLasers),
    .AdcW      (AdcW),
    .TickCycles(TickCycles)
  ) u_sb (
    .clk_i         (clk_i),
    .ref_clk_i     (ref_clk_i),
    .rst_ni        (rst_ni),
    .paddr_i       (paddr_i),
    .psel_i        (psel_i),
    .penable_i     (penable_i),
    .pwrite_i      (pwrite_i),
    .pwdata_i      (pwdata_i),
    .pstrb_i       (pstrb_i),
    .prdata_o      (prdata_o),
    .pready_o      (pready_o),
    .pslverr_o     (pslverr_o),
    .sample_valid_i(sample_valid_i),
    .sample_laser_i(sample_laser_i),
    .sample_kind_i (sample_kind_i),
    .sample_data_i (sample_data_i),
    .sample_error_i(sample_error_i),
    .trip_ni       (trip_ni),
    .interlock_ok_i(interlock_ok_i),
    .laser_en_o    (laser_en_o),
    .fault_o       (fault_o),
    .irq_o         (irq_o)
  );

  // ===========================================================================
  // Checks and messages
  // ===========================================================================

  int    errors = 0;
  int    checks = 0;

  // First cycle of the core domain out of reset, where the parity scan reads
  // laser 0 and the timers start
  longint first_cycle;
  string test_name;

  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  function automatic void note(string text);
    $display("NOTE    [%0d] %s", cycle, text);
  endfunction

  // One comparison of a test, counted so that a test that compares nothing fails
  function automatic void expect_true(bit condition, string text);
    checks++;
    if (!condition) fail(text);
  endfunction

  // ===========================================================================
  // Devices, host side and tests
  // ===========================================================================

  `include "mpsn_lsafe_tb_models.svh"
  `include "mpsn_lsafe_tb_host.svh"
  `include "mpsn_lsafe_tests.svh"
  `include "mpsn_lsafe_tests_clocks.svh"
  `include "mpsn_lsafe_tests_review.svh"
  `include "mpsn_lsafe_tests_targets.svh"
  `include "mpsn_lsafe_tests_random.svh"

  // ===========================================================================
  // Test control
  // ===========================================================================

  longint watchdog;

  function automatic int plusarg_or(string name, int fallback);
    int value;
    if (!$value$plusargs({name, "=%d"}, value)) begin
      value = fallback;
    end
    return value;
  endfunction

  task automatic run_test(string name);
    case (name)
      "regs":              test_regs();
      "apb_errors":        test_apb_errors();
      "lock":              test_lock();
      "states":            test_states();
      "refusals":          test_refusals();
      "causes":            test_causes();
      "all_causes":        test_all_causes();
      "meet":              test_meet();
      "scope":             test_scope();
      "global":            test_global();
      "test_inject":       test_test_inject();
      "limits":            test_limits();
      "samples":           test_samples();
      "counters":          test_counters();
      "drop_error":        test_drop_error();
      "events":            test_events();
      "first":             test_first();
      "timeout":           test_timeout();
      "timeout_period":    test_timeout_period();
      "reset_mid":         test_reset_mid();
      "reset_domains":     test_reset_domains();
      "clock_faults":      test_clock_faults();
      "ls01":              test_ls01();
      "ls02":              test_ls02();
      "ls03":              test_ls03();
      "ls04":              test_ls04();
      "ls05":              test_ls05();
      "target_sample":     test_target_sample();
      "target_spread":     test_target_spread();
      "target_timeout":    test_target_timeout();
      "target_clk_stop":   test_target_clk_stop();
      "target_ref_stop":   test_target_ref_stop();
      "target_startup":    test_target_startup();
      "target_parity":     test_target_parity();
      "target_throughput": test_target_throughput(plusarg_or("COUNT", 20000));
      "target_apb":        test_target_apb(plusarg_or("COUNT", 2000));
      "target_pulse":      test_target_pulse();
      "target_settle":     test_target_settle();
      "random":            test_random(plusarg_or("COUNT", 150000));
      default:             fail($sformatf("unknown test %s", name));
    endcase
  endtask

  initial begin
    rst_ni         = 1'b1;
    psel_i         = 1'b0;
    penable_i      = 1'b0;
    pwrite_i       = 1'b0;
    paddr_i        = '0;
    pwdata_i       = '0;
    pstrb_i        = '0;
    pprot_i        = '0;
    sample_valid_i = 1'b0;
    sample_laser_i = '0;
    sample_kind_i  = 1'b0;
    sample_data_i  = '0;
    sample_error_i = 1'b0;
    models_init();
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "regs";
    end
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) begin
      watchdog = 2_000_000;
    end

    // Asynchronous assertion between two edges
    #0.5;
    rst_ni = 1'b0;
    repeat (6) @(posedge clk_i);
    #(0.4 * clk_period);
    rst_ni      = 1'b1;
    first_cycle = cycle + 3;
    wait_out_of_reset();
    note($sformatf("test %s, %0d lasers, %0d-bit samples, tick of %0d cycles", test_name,
                   NumLasers, AdcW, TickCycles));

    run_test(test_name);

    repeat (32) @(posedge clk_i);
    finish_test();
  end

  task automatic finish_test();
    int unsigned mismatches;
    mismatches = u_sb.report();
    $display("SUMMARY test %s: %0d checks, %0d errors", test_name, checks, errors);
    if (checks == 0) begin
      fail("the test compared nothing");
    end
    if (mismatches == 0 && errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  endtask

  initial begin
    wait (watchdog > 0);
    wait (cycle >= watchdog);
    fail($sformatf("watchdog expired after %0d cycles", watchdog));
    finish_test();
  end

  // A stopped clock halts the cycle count, so time is bounded as well
  initial begin
    wait (watchdog > 0);
    #(4.0 * clk_period * real'(watchdog));
    fail($sformatf("time limit of %0d periods expired", 4 * watchdog));
    finish_test();
  end

  // A scoreboard mismatch ends the test a few cycles later
  initial begin
    wait (u_sb.stopped);
    #(20 * clk_period);
    finish_test();
  end

endmodule
