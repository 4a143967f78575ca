// =============================================================================
// mpsn_wlock_tb.sv : Wavelength-lock controller top-level testbench
// =============================================================================

module mpsn_wlock_tb #(
  parameter int NumChannels = 32,
  parameter int AdcW        = 12
);

  timeunit 1ns;
  timeprecision 1ps;

  import mpsn_wlock_pkg::*;

  localparam int  AdcMax     = (1 << AdcW) - 1;
  localparam int  WindowWait = 24;
  localparam real Pi         = 3.141592653589793;

  // ===========================================================================
  // Block ports
  // ===========================================================================

  logic                   clk_i;
  logic                   rst_ni;
  logic [ApbAddrW-1:0]    paddr_i;
  logic                   psel_i;
  logic                   penable_i;
  logic                   pwrite_i;
  logic [DataW-1:0]       pwdata_i;
  logic [3:0]             pstrb_i;
  logic [2:0]             pprot_i;
  logic [DataW-1:0]       prdata_o;
  logic                   pready_o;
  logic                   pslverr_o;
  logic                   adc_req_valid_o;
  logic                   adc_req_ready_i;
  logic [ChanW-1:0]       adc_req_chan_o;
  logic [TagW-1:0]        adc_req_tag_o;
  logic                   adc_rsp_valid_i;
  logic [TagW-1:0]        adc_rsp_tag_i;
  logic [AdcW-1:0]        adc_rsp_data_i;
  logic                   adc_rsp_error_i;
  logic                   dac_valid_o;
  logic                   dac_ready_i;
  logic [ChanW-1:0]       dac_chan_o;
  logic [CodeW-1:0]       dac_code_o;
  logic                   hold_i;
  logic [NumChannels-1:0] locked_o;
  logic                   irq_o;

  // ===========================================================================
  // Clock, cycle count and reset
  // ===========================================================================

  // The edge that closes cycle x reads cycle == x, as the block's flops do
  longint cycle = 0;

  initial begin
    clk_i = 1'b0;
    forever #1.111 clk_i = ~clk_i;
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  // Copy of the block's reset synchronizer
  logic reset_sync1;
  logic reset_sync2;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_sync1 <= 1'b0;
      reset_sync2 <= 1'b0;
    end else begin
      reset_sync1 <= 1'b1;
      reset_sync2 <= reset_sync1;
    end
  end

  // Block in reset in the cycle that the current edge closes
  function automatic bit sampled_in_reset();
    return !rst_ni || reset_sync2 !== 1'b1;
  endfunction

  longint reset_end_cycle = 0;

  // ===========================================================================
  // Block and scoreboard
  // ===========================================================================

  // A synthesized netlist has no parameters and is of the default size
  mpsn_wlock
`ifndef MPSN_WLOCK_NETLIST
  #(
    .NumChannels(NumChannels),
    .AdcW       (AdcW)
  )
`endif
  u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .paddr_i        (paddr_i),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .pwdata_i       (pwdata_i),
    .pstrb_i        (pstrb_i),
    .pprot_i        (pprot_i),
    .prdata_o       (prdata_o),
    .pready_o       (pready_o),
    .pslverr_o      (pslverr_o),
    .adc_req_valid_o(adc_req_valid_o),
    .adc_req_ready_i(adc_req_ready_i),
    .adc_req_chan_o (adc_req_chan_o),
    .adc_req_tag_o  (adc_req_tag_o),
    .adc_rsp_valid_i(adc_rsp_valid_i),
    .adc_rsp_tag_i  (adc_rsp_tag_i),
    .adc_rsp_data_i (adc_rsp_data_i),
    .adc_rsp_error_i(adc_rsp_error_i),
    .dac_valid_o    (dac_valid_o),
    .dac_ready_i    (dac_ready_i),
    .dac_chan_o     (dac_chan_o),
    .dac_code_o     (dac_code_o),
    .hold_i         (hold_i),
    .locked_o       (locked_o),
    .irq_o          (irq_o)
  );

  mpsn_wlock_sb #(
    .NumChannels(NumChannels),
    .AdcW       (AdcW)
  ) u_sb (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .paddr_i        (paddr_i),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .pwdata_i       (pwdata_i),
    .pstrb_i        (pstrb_i),
    .pprot_i        (pprot_i),
    .prdata_o       (prdata_o),
    .pready_o       (pready_o),
    .pslverr_o      (pslverr_o),
    .adc_req_valid_o(adc_req_valid_o),
    .adc_req_ready_i(adc_req_ready_i),
    .adc_req_chan_o (adc_req_chan_o),
    .adc_req_tag_o  (adc_req_tag_o),
    .adc_rsp_valid_i(adc_rsp_valid_i),
    .adc_rsp_tag_i  (adc_rsp_tag_i),
    .adc_rsp_data_i (adc_rsp_data_i),
    .adc_rsp_error_i(adc_rsp_error_i),
    .dac_valid_o    (dac_valid_o),
    .dac_ready_i    (dac_ready_i),
    .dac_chan_o     (dac_chan_o),
    .dac_code_o     (dac_code_o),
    .hold_i         (hold_i),
    .locked_o       (locked_o),
    .irq_o          (irq_o)
  );

  // ===========================================================================
  // Checks and messages
  // ===========================================================================

  int    errors = 0;
  string test_name;

  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  function automatic void note(string text);
    $display("NOTE    [%0d] %s", cycle, text);
  endfunction

  function automatic void summary(string text);
    $display("SUMMARY %s", text);
  endfunction

  // Every output is low while the block is in reset
  always @(posedge clk_i) begin
    if (sampled_in_reset() && cycle > 0) begin
      if (prdata_o !== '0 || pready_o !== 1'b0 || pslverr_o !== 1'b0 ||
          adc_req_valid_o !== 1'b0 || adc_req_chan_o !== '0 || adc_req_tag_o !== '0 ||
          dac_valid_o !== 1'b0 || dac_chan_o !== '0 || dac_code_o !== '0 ||
          locked_o !== '0 || irq_o !== 1'b0) begin
        fail("an output is not low while the block is in reset");
      end
    end
  end

  // Port activity of a window of cycles, for debugging
  longint trace_from = -1;
  longint trace_to   = -1;

  initial begin
    void'($value$plusargs("TRACE_FROM=%d", trace_from));
    void'($value$plusargs("TRACE_TO=%d", trace_to));
  end

  always @(posedge clk_i) begin
    if (cycle >= trace_from && cycle <= trace_to) begin
      $display("TRACE   [%0d] adc req %b/%b chan %0d tag %02h rsp %b tag %02h err %b dac %b/%b chan %0d code %0d apb %b%b%b",
               cycle, adc_req_valid_o, adc_req_ready_i, adc_req_chan_o, adc_req_tag_o,
               adc_rsp_valid_i, adc_rsp_tag_i, adc_rsp_error_i, dac_valid_o, dac_ready_i,
               dac_chan_o, dac_code_o, psel_i, penable_i, pready_o);
    end
  end

  // ===========================================================================
  // Models, host side and tests
  // ===========================================================================

  `include "mpsn_wlock_tb_regs.svh"
  `include "mpsn_wlock_tb_models.svh"
  `include "mpsn_wlock_tb_host.svh"
  `include "mpsn_wlock_tests.svh"
  `include "mpsn_wlock_tests_loop.svh"
  `include "mpsn_wlock_tests_random.svh"
  `include "mpsn_wlock_tests_gaps.svh"
  `include "mpsn_wlock_tests_lock.svh"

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

  // Cycles after which a test counts as hung
  function automatic longint default_watchdog(string name);
    case (name)
      "regs":  return 1_000_000;
      default: return 10_000_000;
    endcase
  endfunction

  task automatic run_test(string name);
    case (name)
      "regs":            test_regs();
      "enable_lock":     test_enable_lock();
      "unlock_relock":   test_unlock_relock();
      "loss_reacq":      test_loss_reacq();
      "faults":          test_faults();
      "disable_park":    test_disable_park();
      "manual":          test_manual();
      "hold_pin":        test_hold(1'b1);
      "hold_cmd":        test_hold(1'b0);
      "adc_errors":      test_adc_errors();
      "dac_stall":       test_dac_stall();
      "mid_update":      test_mid_update();
      "meet":            test_meet();
      "reset_mid":       test_reset_mid(plusarg_or("ROUNDS", 3));
      "random":          test_random(plusarg_or("COUNT", 1500));
      "acquire":         test_acquire(plusarg_or("HALF_WIDTH", 128), plusarg_or("PLACE", 1));
      "accuracy":        test_accuracy(plusarg_or("UPDATES", 16));
      "tracking":        test_tracking(plusarg_or("UPDATES", 30));
      "step":            test_step();
      "hold_target":     test_hold_target();
      "range":           test_range();
      "through_port":    test_through_port();
      "neighbours":      test_neighbours(plusarg_or("FULL", 0) != 0);
      "throughput":      test_throughput(plusarg_or("FRAMES", 40));
      "apb_waits":       test_apb_waits(plusarg_or("COUNT", 400));
      "wl02":            test_wl02();
      "wl03":            test_wl03();
      "wl04":            test_wl04();
      "cover_gaps":      test_cover_gaps();
      "poll_starve":     test_poll_starve();
      "window_next_update": test_window_next_update();
      "dac_round_robin": test_dac_round_robin();
      "sweep_first_peak":    test_sweep_first_peak();
      "sweep_falling_start": test_sweep_falling_start();
      "sweep_two_peaks":     test_sweep_two_peaks();
      "false_lock_jump":     test_false_lock_jump();
      "unlock_on_fault":     test_unlock_on_fault();
      "lock_then_rail":      test_lock_then_rail();
      "dac_ready_latency":   test_dac_ready_latency();
      "lock_lost_at_entry":  test_lock_lost_at_entry();
      "count_timing":        test_count_timing();
      default:           fail($sformatf("unknown test %s", name));
    endcase
  endtask

  initial begin
    rst_ni          = 1'b1;
    psel_i          = 1'b0;
    penable_i       = 1'b0;
    pwrite_i        = 1'b0;
    paddr_i         = '0;
    pwdata_i        = '0;
    pstrb_i         = '0;
    pprot_i         = '0;
    adc_req_ready_i = 1'b0;
    adc_rsp_valid_i = 1'b0;
    adc_rsp_tag_i   = '0;
    adc_rsp_data_i  = '0;
    adc_rsp_error_i = 1'b0;
    dac_ready_i     = 1'b0;
    hold_i          = 1'b0;
    models_init();
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "regs";
    end
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) begin
      watchdog = default_watchdog(test_name);
    end

    // Asynchronous assertion before the first edge
    #0.5;
    rst_ni = 1'b0;
    models_reset();
    host_reset();
    repeat (6) @(posedge clk_i);
    #0.4;
    rst_ni          = 1'b1;
    reset_end_cycle = cycle + 1;
    note($sformatf("test %s, %0d channels, %0d-bit ADC", test_name, NumChannels, AdcW));

    run_test(test_name);

    repeat (64) @(posedge clk_i);
    finish_test();
  end

  task automatic finish_test();
    if (u_sb.report() == 0 && errors == 0) begin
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

endmodule
