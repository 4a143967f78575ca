// =============================================================================
// mpsn_adcseq_tb.sv : Converter sequencer top-level testbench
// =============================================================================

module mpsn_adcseq_tb #(
  parameter int NumConv     = 4,
  parameter int MuxW        = 5,
  parameter int NumChannels = 32,
  parameter int NumLasers   = 16,
  parameter int AdcW        = 12,
  parameter int LockDepth   = 16
);

  timeunit 1ns;
  timeprecision 1ps;

  import mpsn_adcseq_pkg::*;

  localparam int  AdcMax    = (1 << AdcW) - 1;
  localparam int  NumInputs = 1 << MuxW;
  localparam real Period    = 2.222;

  // ===========================================================================
  // Block ports
  // ===========================================================================

  logic                         clk_i;
  logic                         rst_ni;
  logic [ApbAddrW-1:0]          paddr_i;
  logic                         psel_i;
  logic                         penable_i;
  logic                         pwrite_i;
  word_t                        pwdata_i;
  logic [3:0]                   pstrb_i;
  logic [2:0]                   pprot_i;
  word_t                        prdata_o;
  logic                         pready_o;
  logic                         pslverr_o;
  logic                         lock_req_valid_i;
  logic                         lock_req_ready_o;
  chan_t                        lock_req_chan_i;
  tag_t                         lock_req_tag_i;
  logic                         lock_rsp_valid_o;
  tag_t                         lock_rsp_tag_o;
  logic [AdcW-1:0]              lock_rsp_data_o;
  logic                         lock_rsp_error_o;
  logic                         safe_valid_o;
  laser_t                       safe_laser_o;
  logic                         safe_kind_o;
  logic [AdcW-1:0]              safe_data_o;
  logic                         safe_error_o;
  logic [NumConv-1:0][MuxW-1:0] conv_sel_o;
  logic [NumConv-1:0]           conv_start_o;
  logic [NumConv-1:0]           conv_abort_o;
  logic [NumConv-1:0]           conv_eoc_i;
  logic [NumConv-1:0][AdcW-1:0] conv_data_i;
  logic                         irq_o;

  // ===========================================================================
  // Clock and cycle count
  // ===========================================================================

  // The edge that closes cycle x reads cycle == x
  longint cycle = 0;

  initial begin
    clk_i = 1'b0;
    forever #(Period / 2.0) clk_i = ~clk_i;
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Block and scoreboard
  // ===========================================================================

  mpsn_adcseq #(
    .NumConv    (NumConv),
    .MuxW       (MuxW),
    .NumChannels(NumChannels),
    .NumLasers  (NumLasers),
    .AdcW       (AdcW),
    .LockDepth  (LockDepth)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .paddr_i         (paddr_i),
    .psel_i          (psel_i),
    .penable_i       (penable_i),
    .pwrite_i        (pwrite_i),
    .pwdata_i        (pwdata_i),
    .pstrb_i         (pstrb_i),
    .pprot_i         (pprot_i),
    .prdata_o        (prdata_o),
    .pready_o        (pready_o),
    .pslverr_o       (pslverr_o),
    .lock_req_valid_i(lock_req_valid_i),
    .lock_req_ready_o(lock_req_ready_o),
    .lock_req_chan_i (lock_req_chan_i),
    .lock_req_tag_i  (lock_req_tag_i),
    .lock_rsp_valid_o(lock_rsp_valid_o),
    .lock_rsp_tag_o  (lock_rsp_tag_o),
    .lock_rsp_data_o (lock_rsp_data_o),
    .lock_rsp_error_o(lock_rsp_error_o),
    .safe_valid_o    (safe_valid_o),
    .safe_laser_o    (safe_laser_o),
    .safe_kind_o     (safe_kind_o),
    .safe_data_o     (safe_data_o),
    .safe_error_o    (safe_error_o),
    .conv_sel_o      (conv_sel_o),
    .conv_start_o    (conv_start_o),
    .conv_abort_o    (conv_abort_o),
    .conv_eoc_i      (conv_eoc_i),
    .conv_data_i     (conv_data_i),
    .irq_o           (irq_o)
  );

  mpsn_adcseq_sb #(
    .NumConv    (NumConv),
    .MuxW       (MuxW),
    .NumChannels(NumChannels),
    .NumLasers  (NumLasers),
    .AdcW       (AdcW),
    .LockDepth  (LockDepth)
  ) u_sb (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .paddr_i         (paddr_i),
    .psel_i          (psel_i),
    .penable_i       (penable_i),
    .pwrite_i        (pwrite_i),
    .pwdata_i        (pwdata_i),
    .pstrb_i         (pstrb_i),
    .prdata_o        (prdata_o),
    .pready_o        (pready_o),
    .pslverr_o       (pslverr_o),
    .lock_req_valid_i(lock_req_valid_i),
    .lock_req_ready_o(lock_req_ready_o),
    .lock_req_chan_i (lock_req_chan_i),
    .lock_req_tag_i  (lock_req_tag_i),
    .lock_rsp_valid_o(lock_rsp_valid_o),
    .lock_rsp_tag_o  (lock_rsp_tag_o),
    .lock_rsp_data_o (lock_rsp_data_o),
    .lock_rsp_error_o(lock_rsp_error_o),
    .safe_valid_o    (safe_valid_o),
    .safe_laser_o    (safe_laser_o),
    .safe_kind_o     (safe_kind_o),
    .safe_data_o     (safe_data_o),
    .safe_error_o    (safe_error_o),
    .conv_sel_o      (conv_sel_o),
    .conv_start_o    (conv_start_o),
    .conv_abort_o    (conv_abort_o),
    .conv_eoc_i      (conv_eoc_i),
    .conv_data_i     (conv_data_i),
    .irq_o           (irq_o)
  );

  // ===========================================================================
  // Checks and messages
  // ===========================================================================

  int     checks = 0;
  string  test_name;
  longint first_cycle;
  bit     finished;

  // The first failed check ends the run
  function automatic void fail(string text);
    if (finished) return;
    finished = 1'b1;
    $display("ERROR: [%0d] %s", cycle, text);
    $display("TEST FAILED");
    $fatal(1, "test %s failed", test_name);
  endfunction

  function automatic void note(string text);
    $display("NOTE    [%0d] %s", cycle, text);
  endfunction

  function automatic void expect_true(bit condition, string text);
    checks++;
    if (!condition) fail(text);
  endfunction

  function automatic int plusarg_or(string name, int fallback);
    int value;
    if (!$value$plusargs({name, "=%d"}, value)) value = fallback;
    return value;
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk_i);
  endtask

  // Port activity of a window of cycles, for debugging
  longint trace_from = -1;
  longint trace_to = -1;

  initial begin
    void'($value$plusargs("TRACE_FROM=%d", trace_from));
    void'($value$plusargs("TRACE_TO=%d", trace_to));
  end

  always @(posedge clk_i) begin
    if (cycle >= trace_from && cycle <= trace_to) begin
      $display("TRACE   [%0d] req %b/%b %0d %02h rsp %b %02h %0h %b safe %b %0d/%b %0h %b start %b abort %b eoc %b sel %h apb %b%b%b %03h %b irq %b",
               cycle, lock_req_valid_i, lock_req_ready_o, lock_req_chan_i, lock_req_tag_i,
               lock_rsp_valid_o, lock_rsp_tag_o, lock_rsp_data_o, lock_rsp_error_o, safe_valid_o,
               safe_laser_o, safe_kind_o, safe_data_o, safe_error_o, conv_start_o, conv_abort_o,
               conv_eoc_i, conv_sel_o, psel_i, penable_i, pwrite_i, paddr_i, pready_o, irq_o);
    end
  end

  // ===========================================================================
  // Devices, host side and tests
  // ===========================================================================

  `include "mpsn_adcseq_tb_models.svh"
  `include "mpsn_adcseq_tb_host.svh"
  `include "mpsn_adcseq_cal_ref.svh"
  `include "mpsn_adcseq_tests.svh"
  `include "mpsn_adcseq_tests_directed.svh"

  // ===========================================================================
  // Reset
  // ===========================================================================

  // Asserts rst_ni between two edges and returns in the cycle before the
  // first cycle out of reset, so that a following access or request comes
  // in that first cycle
  task automatic reset_block(int edges = 6);
    @(negedge clk_i);
    #(0.3 * Period);
    rst_ni = 1'b0;
    models_reset();
    repeat (edges) @(posedge clk_i);
    #(0.4 * Period);
    rst_ni      = 1'b1;
    first_cycle = cycle + 3;
    do @(negedge clk_i); while (cycle < first_cycle - 1);
  endtask

  // ===========================================================================
  // Test control
  // ===========================================================================

  longint watchdog;

  task automatic run_test(string name);
    bit found;
    case (name)
      "smoke":  test_smoke();
      "random": test_random(plusarg_or("COUNT", 400));
      default: begin
        run_directed(name, found);
        if (!found) fail($sformatf("unknown test %s", name));
      end
    endcase
  endtask

  initial begin
    rst_ni           = 1'b1;
    psel_i           = 1'b0;
    penable_i        = 1'b0;
    pwrite_i         = 1'b0;
    paddr_i          = '0;
    pwdata_i         = '0;
    pstrb_i          = '0;
    pprot_i          = '0;
    lock_req_valid_i = 1'b0;
    lock_req_chan_i  = '0;
    lock_req_tag_i   = '0;
    conv_eoc_i       = '0;
    conv_data_i      = '0;
    models_init();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 2_000_000;

    // Asynchronous assertion before the first edge
    #(0.2 * Period);
    rst_ni = 1'b0;
    repeat (6) @(posedge clk_i);
    #(0.4 * Period);
    rst_ni      = 1'b1;
    first_cycle = cycle + 3;
    do @(negedge clk_i); while (cycle < first_cycle - 1);
    note($sformatf("test %s, %0d converters, %0d channels, %0d lasers, %0d-bit samples, LockDepth %0d, MuxW %0d",
                   test_name, NumConv, NumChannels, NumLasers, AdcW, LockDepth, MuxW));

    run_test(test_name);
    drain();
    finish_test();
  end

  // Every accepted job must end: RUN off, then every owed result and IDLE
  task automatic drain();
    bit               error;
    logic [DataW-1:0] status;
    longint           start;
    for (int k = 0; k < NumConv; k++) conv_fault[k] = FaultNone;
    for (int k = 0; k < NumConv; k++) conv_fault_count[k] = 0;
    for (int k = 0; k < NumConv; k++) conv_fault_percent[k] = 0;
    for (int k = 0; k < NumConv; k++) conv_idle_end_rate[k] = 0;
    for (int c = 0; c < 64; c++) lock_enable[c] = 1'b0;
    reg_write(RegCtrl, 32'h0, error);
    reg_write(RegScanCtrl, 32'h0, error);
    start = cycle;
    while (u_sb.lock_open() != 0 || u_sb.safety_open() != 0) begin
      wait_cycles(16);
      if (cycle - start > drain_limit()) begin
        fail($sformatf("%0d lock requests and %0d scan entries still owed a result %0d cycles after RUN was cleared",
                       u_sb.lock_open(), u_sb.safety_open(), cycle - start));
      end
    end
    wait_idle(drain_limit());
    expect_true(u_sb.lock_open() == 0 && u_sb.safety_open() == 0, "results owed at the end");
    wait_cycles(64);
  endtask

  task automatic finish_test();
    int mismatches;
    if (finished) return;
    mismatches = u_sb.report();
    $display("SUMMARY test %s: %0d checks, %0d lock requests sent, %0d answered, %0d dropped, %0d safety samples",
             test_name, checks, lock_sent, lock_answered, lock_unmatched, safe_count);
    if (checks == 0) fail("the test compared nothing");
    if (mismatches != 0) fail("the scoreboard found mismatches");
    finished = 1'b1;
    $display("TEST PASSED");
    $finish;
  endtask

  initial begin
    wait (watchdog > 0);
    wait (cycle >= watchdog);
    fail($sformatf("watchdog expired after %0d cycles", watchdog));
  end

  // ===========================================================================
  // FAILED entries of the random test
  // ===========================================================================

  // This block stays after the initial blocks above. A process declared
  // before them shifts their random seeds and so changes every test's traffic.
  always @(posedge clk_i) begin
    for (int k = 0; k < NumConv; k++) begin
      if (u_sb.conv_failed(k) && !random_failed_now[k]) begin
        random_failed_entries++;
        random_failed_since[k] = cycle;
        random_restart_wait[k] = -1;
      end
      if (!u_sb.conv_failed(k) && random_failed_now[k] && random_rounds_on &&
          cycle - random_failed_since[k] > random_failed_longest) begin
        random_failed_longest = cycle - random_failed_since[k];
      end
      random_failed_now[k] = u_sb.conv_failed(k);
    end

    // Passes of a list with error entries at a zero period
    if (safe_valid_o && random_rounds_on && random_scan && !random_usable && random_period == 0 &&
        random_length > 0) begin
      random_list_samples++;
      random_zero_error_samples++;
      if (random_list_samples / random_length > random_zero_error_passes) begin
        random_zero_error_passes = random_list_samples / random_length;
      end
    end
  end

endmodule
