// =============================================================================
// mpsn_adcseq_sys_tb.sv : Lock controller, sequencer and safety monitor
// =============================================================================

module mpsn_adcseq_sys_tb;

  timeunit 1ns;
  timeprecision 1ps;

  // ===========================================================================
  // Sizes and settings
  // ===========================================================================

  localparam int NumConv     = 3;
  localparam int MuxW        = 5;
  localparam int NumChannels = 4;
  localparam int NumLasers   = 6;
  localparam int AdcW        = 12;
  localparam int LockDepth   = 4;
  localparam int TickCycles  = 16;

  localparam int AdcMax = (1 << AdcW) - 1;
  localparam int AddrW  = 13;
  localparam int DataW  = 32;
  localparam int TagW   = 8;

  // Converter 2 is stopped. It serves lock channel 3 and lasers 4 and 5.
  localparam int StopConv = 2;

  localparam int ConvMax       = 200;
  localparam int ScanPeriod    = 2000;
  localparam int SlotCycles    = 80;
  localparam int SampleTimeout = 8000;
  localparam int SweepHalf     = 160;
  localparam int MissLimit     = 8;

  function automatic int chan_conv(int c);
    return (c < 2) ? 0 : (c == 2) ? 1 : 2;
  endfunction

  function automatic int laser_conv(int k);
    return k / 2;
  endfunction

  // ===========================================================================
  // Clocks and cycle count
  // ===========================================================================

  // The edge that closes cycle x reads cycle == x
  longint cycle = 0;

  logic clk_i;
  logic ref_clk_i;
  logic rst_ni;

  initial begin
    clk_i = 1'b0;
    forever #1.111 clk_i = ~clk_i;
  end

  initial begin
    ref_clk_i = 1'b0;
    #0.9;
    forever #4.444 ref_clk_i = ~ref_clk_i;
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // APB bus, one master and three slaves
  // ===========================================================================

  typedef enum int {
    BlockSeq  = 0,
    BlockLock = 1,
    BlockSafe = 2
  } block_e;

  logic [AddrW-1:0] paddr;
  logic [2:0]       psel;
  logic             penable;
  logic             pwrite;
  logic [DataW-1:0] pwdata;
  logic [3:0]       pstrb;
  logic [2:0]       pprot;

  logic [DataW-1:0] seq_prdata;
  logic             seq_pready;
  logic             seq_pslverr;
  logic [DataW-1:0] lock_prdata;
  logic             lock_pready;
  logic             lock_pslverr;
  logic [DataW-1:0] safe_prdata;
  logic             safe_pready;
  logic             safe_pslverr;

  // ===========================================================================
  // Connections
  // ===========================================================================

  logic                          lock_req_valid;
  logic                          lock_req_ready;
  logic [5:0]                    lock_req_chan;
  logic [TagW-1:0]               lock_req_tag;
  logic                          lock_rsp_valid;
  logic [TagW-1:0]               lock_rsp_tag;
  logic [AdcW-1:0]               lock_rsp_data;
  logic                          lock_rsp_error;
  logic                          safe_valid;
  logic [5:0]                    safe_laser;
  logic                          safe_kind;
  logic [AdcW-1:0]               safe_data;
  logic                          safe_error;
  logic [NumConv-1:0][MuxW-1:0]  conv_sel_o;
  logic [NumConv-1:0]            conv_start_o;
  logic [NumConv-1:0]            conv_abort_o;
  logic [NumConv-1:0]            conv_eoc_i;
  logic [NumConv-1:0][AdcW-1:0]  conv_data_i;
  logic                          dac_valid;
  logic                          dac_ready;
  logic [5:0]                    dac_chan;
  logic [15:0]                   dac_code;
  logic [NumChannels-1:0]        locked_o;
  logic [NumLasers-1:0]          laser_en_o;
  logic                          fault_o;
  logic                          seq_irq;
  logic                          lock_irq;
  logic                          safe_irq;

  // ===========================================================================
  // Blocks
  // ===========================================================================

  mpsn_wlock #(
    .NumChannels(NumChannels),
    .AdcW       (AdcW)
  ) u_wlock (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .paddr_i        (paddr),
    .psel_i         (psel[BlockLock]),
    .penable_i      (penable && psel[BlockLock]),
    .pwrite_i       (pwrite),
    .pwdata_i       (pwdata),
    .pstrb_i        (pstrb),
    .pprot_i        (pprot),
    .prdata_o       (lock_prdata),
    .pready_o       (lock_pready),
    .pslverr_o      (lock_pslverr),
    .adc_req_valid_o(lock_req_valid),
    .adc_req_ready_i(lock_req_ready),
    .adc_req_chan_o (lock_req_chan),
    .adc_req_tag_o  (lock_req_tag),
    .adc_rsp_valid_i(lock_rsp_valid),
    .adc_rsp_tag_i  (lock_rsp_tag),
    .adc_rsp_data_i (lock_rsp_data),
    .adc_rsp_error_i(lock_rsp_error),
    .dac_valid_o    (dac_valid),
    .dac_ready_i    (dac_ready),
    .dac_chan_o     (dac_chan),
    .dac_code_o     (dac_code),
    .hold_i         (1'b0),
    .locked_o       (locked_o),
    .irq_o          (lock_irq)
  );

  mpsn_adcseq #(
    .NumConv    (NumConv),
    .MuxW       (MuxW),
    .NumChannels(NumChannels),
    .NumLasers  (NumLasers),
    .AdcW       (AdcW),
    .LockDepth  (LockDepth)
  ) u_adcseq (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .paddr_i         (paddr[11:0]),
    .psel_i          (psel[BlockSeq]),
    .penable_i       (penable && psel[BlockSeq]),
    .pwrite_i        (pwrite),
    .pwdata_i        (pwdata),
    .pstrb_i         (pstrb),
    .pprot_i         (pprot),
    .prdata_o        (seq_prdata),
    .pready_o        (seq_pready),
    .pslverr_o       (seq_pslverr),
    .lock_req_valid_i(lock_req_valid),
    .lock_req_ready_o(lock_req_ready),
    .lock_req_chan_i (lock_req_chan),
    .lock_req_tag_i  (lock_req_tag),
    .lock_rsp_valid_o(lock_rsp_valid),
    .lock_rsp_tag_o  (lock_rsp_tag),
    .lock_rsp_data_o (lock_rsp_data),
    .lock_rsp_error_o(lock_rsp_error),
    .safe_valid_o    (safe_valid),
    .safe_laser_o    (safe_laser),
    .safe_kind_o     (safe_kind),
    .safe_data_o     (safe_data),
    .safe_error_o    (safe_error),
    .conv_sel_o      (conv_sel_o),
    .conv_start_o    (conv_start_o),
    .conv_abort_o    (conv_abort_o),
    .conv_eoc_i      (conv_eoc_i),
    .conv_data_i     (conv_data_i),
    .irq_o           (seq_irq)
  );

  mpsn_lsafe #(
    .NumLasers (NumLasers),
    .AdcW      (AdcW),
    .TickCycles(TickCycles)
  ) u_lsafe (
    .clk_i         (clk_i),
    .ref_clk_i     (ref_clk_i),
    .rst_ni        (rst_ni),
    .paddr_i       (paddr[11:0]),
    .psel_i        (psel[BlockSafe]),
    .penable_i     (penable && psel[BlockSafe]),
    .pwrite_i      (pwrite),
    .pwdata_i      (pwdata),
    .pstrb_i       (pstrb),
    .pprot_i       (pprot),
    .prdata_o      (safe_prdata),
    .pready_o      (safe_pready),
    .pslverr_o     (safe_pslverr),
    .sample_valid_i(safe_valid),
    .sample_laser_i(safe_laser),
    .sample_kind_i (safe_kind),
    .sample_data_i (safe_data),
    .sample_error_i(safe_error),
    .trip_ni       ({NumLasers{1'b1}}),
    .interlock_ok_i(1'b1),
    .laser_en_o    (laser_en_o),
    .fault_o       (fault_o),
    .irq_o         (safe_irq)
  );

  // ===========================================================================
  // Checks and messages
  // ===========================================================================

  int checks = 0;

  // The first failed check ends the test
  function automatic void fail(string text);
    $display("ERROR: [%0d] %s", cycle, text);
    $fatal(1, "test failed");
  endfunction

  function automatic void expect_true(bit condition, string text);
    checks++;
    if (!condition) fail(text);
  endfunction

  function automatic void note(string text);
    $display("NOTE    [%0d] %s", cycle, text);
  endfunction

  // SETTLE as programmed, for the converter model's check
  int seq_settle = 16;

  // Port models and monitors act once the blocks are out of reset
  bit live = 1'b0;

  // Every transferred lock request is answered once, by its tag
  int     tag_open [1 << TagW];
  longint lock_requests;
  longint lock_responses;
  longint lock_errors;
  longint safe_samples;
  longint safe_errors;

  `include "mpsn_adcseq_sys_models.svh"
  `include "mpsn_adcseq_sys_host.svh"

  // ===========================================================================
  // Port monitors
  // ===========================================================================

  always @(posedge clk_i) begin
    if (live) begin
      if (lock_rsp_valid === 1'b1 && safe_valid === 1'b1) begin
        fail("lock response and safety sample in one cycle");
      end
      if (lock_rsp_valid === 1'b1) begin
        if (tag_open[lock_rsp_tag] == 0) begin
          fail($sformatf("lock response with tag %02h, which has no request outstanding",
                         lock_rsp_tag));
        end
        tag_open[lock_rsp_tag]--;
        lock_responses++;
        if (lock_rsp_error === 1'b1) lock_errors++;
      end
      if (lock_req_valid === 1'b1 && lock_req_ready === 1'b1) begin
        tag_open[lock_req_tag]++;
        lock_requests++;
      end
      if (safe_valid === 1'b1) begin
        if (int'(safe_laser) >= NumLasers) begin
          fail($sformatf("safety sample of laser %0d, only %0d scanned", safe_laser, NumLasers));
        end
        safe_samples++;
        if (safe_error === 1'b1) safe_errors++;
      end
    end
  end

  // Channels and lasers that must keep running
  logic [NumChannels-1:0] lock_watch = '0;
  logic [NumLasers-1:0]   laser_watch = '0;

  always @(posedge clk_i) begin
    if ((locked_o & lock_watch) !== lock_watch) begin
      fail($sformatf("locked_o %b lost a watched channel (%b)", locked_o, lock_watch));
    end
    if ((laser_en_o & laser_watch) !== laser_watch) begin
      fail($sformatf("laser_en_o %b lost a watched laser (%b)", laser_en_o, laser_watch));
    end
  end

  // ===========================================================================
  // Test
  // ===========================================================================

  longint watchdog;

  initial begin
    longint start;
    longint locked_at;
    longint stopped_at;
    longint failed_at;
    longint fault_at;
    longint adc_fault_at;
    logic [DataW-1:0] data;

    rst_ni = 1'b1;
    models_init();
    foreach (tag_open[t]) tag_open[t] = 0;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 1_500_000;

    // Asynchronous assertion between two edges
    #0.5;
    rst_ni = 1'b0;
    repeat (6) @(posedge clk_i);
    #0.9;
    rst_ni = 1'b1;
    repeat (4) @(posedge clk_i);
    live = 1'b1;
    repeat (4) @(posedge clk_i);
    note($sformatf("%0d converters, %0d lock channels, %0d lasers, converter %0d to stop",
                   NumConv, NumChannels, NumLasers, StopConv));

    check_ids();
    setup_sequencer();
    setup_safety();
    setup_lock();

    // Acquisition
    start = cycle;
    wait_locked('1, 1_000_000, "acquisition");
    locked_at = cycle - start;
    note($sformatf("every channel LOCKED %0d cycles after the first ENABLE", locked_at));
    lock_watch  = '1;
    laser_watch = '1;
    repeat (20 * NumChannels * SlotCycles) @(posedge clk_i);
    check_healthy_start();

    // Converter stop
    lock_watch  = ~(NumChannels'(1) << 3);
    laser_watch = ~(NumLasers'(3) << 4);
    @(posedge clk_i);
    conv_stopped[StopConv] = 1'b1;
    stopped_at = cycle;
    note($sformatf("converter %0d stopped", StopConv));

    wait_reg(BlockSeq, SeqStatus, 32'h1 << (16 + StopConv), 32'h1 << (16 + StopConv),
             4 * (FailLimitReset + 1) * (2 * ConvMax + 64), "converter FAILED");
    failed_at = cycle - stopped_at;
    read_reg(BlockSeq, SeqStatus, data);
    expect_true(data[23:16] == 8'(1 << StopConv),
                $sformatf("STATUS.FAILED %02h, only converter %0d stopped", data[23:16], StopConv));
    read_reg(BlockSeq, SeqEvents, data);
    expect_true(data[StopConv] && data[8 + StopConv],
                $sformatf("EVENTS %06h without TIMEOUT and FAILED of converter %0d", data, StopConv));
    expect_true((data[7:0] & ~8'(1 << StopConv)) == 0 && (data[15:8] & ~8'(1 << StopConv)) == 0,
                $sformatf("EVENTS %06h names a converter that did not stop", data));
    read_reg(BlockSeq, SeqTimeouts, data);
    expect_true(data[15:0] >= FailLimitReset,
                $sformatf("TIMEOUTS %0d, below FAIL_LIMIT %0d", data[15:0], FailLimitReset));

    // Lock channel 3 sees only error responses and faults on missing samples
    wait_reg(BlockLock, lock_window(3, LockWinState), 32'h700F, 32'h4008,
             (MissLimit + 8) * NumChannels * SlotCycles, "channel 3 FAULT with reason ADC");
    adc_fault_at = cycle - stopped_at;

    // Lasers 4 and 5 lose every good POWER sample
    for (int k = 4; k < NumLasers; k++) begin
      // The last good POWER sample is at most one conversion after the stop
      wait_reg(BlockSafe, safe_window(k, SafeWinStatus), 32'h3, 32'h2,
               stopped_at + 2 * SampleTimeout + 4 + ConvTimeMax + 64 - cycle,
               $sformatf("laser %0d FAULT within twice SAMPLE_TIMEOUT plus 4", k));
    end
    fault_at = cycle - stopped_at;
    for (int k = 4; k < NumLasers; k++) begin
      read_reg(BlockSafe, safe_window(k, SafeWinStatus), data);
      expect_true(data[24:16] == 9'h010,
                  $sformatf("laser %0d in FAULT with causes %03h, expected NO_SAMPLE only", k,
                            data[24:16]));
      expect_true(laser_en_o[k] === 1'b0, $sformatf("laser_en_o of laser %0d high in FAULT", k));
    end
    read_reg(BlockSafe, SafeFirstFault, data);
    expect_true(data[31] && !data[8] && data[5:0] == 6'd4 && data[15:12] == 4'd4,
                $sformatf("FIRST_FAULT %08h, expected laser 4 with NO_SAMPLE", data));
    read_reg(BlockSafe, SafeFaultCount, data);
    expect_true(data[15:0] == 16'd2, $sformatf("FAULT_COUNT %0d, expected 2", data[15:0]));
    expect_true(fault_o === 1'b1, "fault_o low with two lasers in FAULT");

    // The others run on for three sample timeout periods
    repeat (3 * SampleTimeout) @(posedge clk_i);
    check_healthy_end();

    // Exactly once: with the controller stopped every request is answered
    lock_watch  = '0;
    laser_watch = '0;
    write_ok(BlockLock, LockCtrl, 32'h0, "controller RUN cleared");
    repeat (4 * (2 * ConvMax + 64)) @(posedge clk_i);
    for (int t = 0; t < (1 << TagW); t++) begin
      expect_true(tag_open[t] == 0,
                  $sformatf("%0d lock requests with tag %02h never answered", tag_open[t], t));
    end
    expect_true(lock_requests == lock_responses,
                $sformatf("%0d lock requests and %0d responses", lock_requests, lock_responses));

    $display("SUMMARY adcseq_system: every channel LOCKED after %0d cycles, converter %0d FAILED %0d cycles after its stop",
             locked_at, StopConv, failed_at);
    $display("SUMMARY adcseq_system: channel 3 seen in FAULT with reason ADC %0d cycles after the stop, lasers 4 and 5 seen in FAULT with NO_SAMPLE after %0d (SAMPLE_TIMEOUT %0d)",
             adc_fault_at, fault_at, SampleTimeout);
    $display("SUMMARY adcseq_system: %0d lock requests answered once each, %0d with the error flag, %0d safety samples, %0d with the error flag, %0d checks",
             lock_requests, lock_errors, safe_samples, safe_errors, checks);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    wait (watchdog > 0);
    wait (cycle >= watchdog);
    fail($sformatf("watchdog expired after %0d cycles", watchdog));
  end

endmodule
