// =============================================================================
// mpsn_adcseq_gl_tb.sv : Converter sequencer netlist test from unknown state
// =============================================================================

module mpsn_adcseq_gl_tb;

  timeunit 1ns;
  timeprecision 1ps;

  // The netlist has no parameters, so the testbench takes the synthesized size
  localparam int     NumConv     = 4;
  localparam int     MuxW        = 5;
  localparam int     NumChannels = 32;
  localparam int     NumLasers   = 16;
  localparam int     AdcW        = 12;
  localparam int     AdcMax      = (1 << AdcW) - 1;
  localparam int     NumInputs   = 1 << MuxW;
  localparam longint Watchdog    = 40000;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [11:0] IdAddr         = 12'h000;
  localparam logic [11:0] BuildAddr      = 12'h004;
  localparam logic [11:0] BuildDepthAddr = 12'h008;
  localparam logic [11:0] CtrlAddr       = 12'h010;
  localparam logic [11:0] StatusAddr     = 12'h014;
  localparam logic [11:0] ScanCtrlAddr   = 12'h020;
  localparam logic [11:0] ScanLengthAddr = 12'h024;
  localparam logic [11:0] ScanPeriodAddr = 12'h028;
  localparam logic [11:0] SettleAddr     = 12'h030;
  localparam logic [11:0] EventsAddr     = 12'h040;
  localparam logic [11:0] IrqEnableAddr  = 12'h044;
  localparam logic [11:0] IrqPendingAddr = 12'h048;
  localparam logic [11:0] TimeoutsAddr   = 12'h060;
  localparam logic [11:0] SpuriousAddr   = 12'h064;
  localparam logic [11:0] OverrunsAddr   = 12'h068;
  localparam logic [11:0] ParityErrsAddr = 12'h06C;
  localparam logic [11:0] LockErrorsAddr = 12'h070;
  localparam logic [11:0] ScanErrorsAddr = 12'h074;
  localparam logic [11:0] ClampsAddr     = 12'h078;

  localparam logic [31:0] IdValue         = 32'h4153_0103;
  localparam logic [31:0] BuildValue      = 32'h0C10_2054;
  localparam logic [31:0] BuildDepthValue = 32'd16;
  localparam logic [31:0] StatusIdle      = 32'h0000_0001;
  localparam logic [31:0] StatusInit      = 32'h0000_0002;
  localparam logic [31:0] CalReset        = 32'h4000_0000;

  localparam int EvLockError = 19;
  localparam int EvScanError = 20;

  function automatic logic [11:0] conv_min_addr(int k);
    return 12'h080 + 12'(8 * k);
  endfunction

  function automatic logic [11:0] conv_max_addr(int k);
    return 12'h084 + 12'(8 * k);
  endfunction

  function automatic logic [11:0] scan_addr(int index);
    return 12'h200 + 12'(4 * index);
  endfunction

  function automatic logic [11:0] route_addr(int source);
    return 12'h400 + 12'(4 * source);
  endfunction

  function automatic logic [11:0] cal_addr(int source);
    return 12'h800 + 12'(4 * source);
  endfunction

  // ===========================================================================
  // Test settings
  // ===========================================================================

  localparam int ConvMin      = 24;
  localparam int ConvMax      = 120;
  localparam int ConvMinReset = 20;
  localparam int ConvMaxReset = 4000;
  localparam int Settle       = 4;
  localparam int ScanPeriod   = 5000;
  localparam int ScanLength   = 6;
  localparam int Passes       = 3;

  // Covers the quiet period of 4,000 cycles ahead of converter 2's first
  // conversion
  localparam int ResponseLimit = 8000;

  // Lock channels of the directed cases, and the input whose converter never
  // ends a conversion
  localparam int RefusedChan = 7;
  localparam int StallChan   = 20;
  localparam int StallConv   = 3;
  localparam int StallMux    = 17;

  // Converter 2 keeps the window of reset, so its first start must wait out
  // a quiet period of 4,000 cycles
  localparam int ResetWindowConv = 2;

  function automatic int window_max(int k);
    return k == ResetWindowConv ? ConvMaxReset : ConvMax;
  endfunction

  // Fixed conversion time of each converter, inside its window
  function automatic int conv_time(int k);
    return 30 + 5 * k;
  endfunction

  // Code of conversion n of input sel, a fixed level per input with a small
  // four-step pattern that makes the averaging round
  function automatic int sample_value(int k, int sel, int n);
    return (256 + 97 * sel + 13 * k + 7 * (n % 4)) & AdcMax;
  endfunction

  // ===========================================================================
  // Block ports
  // ===========================================================================

  logic                    clk_i;
  logic                    rst_ni;
  logic [11:0]             paddr_i;
  logic                    psel_i;
  logic                    penable_i;
  logic                    pwrite_i;
  logic [31:0]             pwdata_i;
  logic [3:0]              pstrb_i;
  logic [2:0]              pprot_i;
  logic [31:0]             prdata_o;
  logic                    pready_o;
  logic                    pslverr_o;
  logic                    lock_req_valid_i;
  logic                    lock_req_ready_o;
  logic [5:0]              lock_req_chan_i;
  logic [7:0]              lock_req_tag_i;
  logic                    lock_rsp_valid_o;
  logic [7:0]              lock_rsp_tag_o;
  logic [AdcW-1:0]         lock_rsp_data_o;
  logic                    lock_rsp_error_o;
  logic                    safe_valid_o;
  logic [5:0]              safe_laser_o;
  logic                    safe_kind_o;
  logic [AdcW-1:0]         safe_data_o;
  logic                    safe_error_o;
  logic [NumConv*MuxW-1:0] conv_sel_o;
  logic [NumConv-1:0]      conv_start_o;
  logic [NumConv-1:0]      conv_abort_o;
  logic [NumConv-1:0]      conv_eoc_i;
  logic [NumConv*AdcW-1:0] conv_data_i;
  logic                    irq_o;

  mpsn_adcseq u_dut (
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

  // ===========================================================================
  // Clock, cycle count and watchdog
  // ===========================================================================

  // 450 MHz. Cycle n runs from rising edge n to rising edge n + 1. Inputs
  // change at falling edges and flop outputs are read there.
  longint cycle = 0;

  initial begin
    clk_i = 1'b0;
    forever begin
      #1.111 clk_i = 1'b1;
      #1.111 clk_i = 1'b0;
    end
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle >= Watchdog) fail($sformatf("watchdog: run not ended after %0d cycles", cycle));
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  int checks = 0;

  function automatic void fail(string text);
    $display("ERROR: %0t: cycle %0d: %s", $time, cycle, text);
    $display("TEST FAILED");
    $fatal(1, "first failed check");
  endfunction

  function automatic void expect_equal(logic [31:0] actual, logic [31:0] expected, string what);
    checks++;
    if (actual !== expected) fail($sformatf("%s is %h, expected %h", what, actual, expected));
  endfunction

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endfunction

  // ===========================================================================
  // Reset state
  // ===========================================================================

  // released rises with rst_ni. The block leaves reset on the third rising
  // edge after it, which opens first_cycle.
  bit     released    = 1'b0;
  longint first_cycle = 0;

  // ===========================================================================
  // Routes and calibration as programmed
  // ===========================================================================

  bit route_en    [256];
  int route_conv  [256];
  int route_mux   [256];
  int route_avg   [256];
  int cal_offset  [256];
  int cal_gain    [256];
  int input_source[NumConv][NumInputs];
  int scan_laser  [ScanLength + 1];
  bit scan_kind   [ScanLength + 1];

  initial begin
    for (int source = 0; source < 256; source++) begin
      route_en[source]   = 1'b0;
      cal_offset[source] = 0;
      cal_gain[source]   = 32'h4000;
    end
    for (int k = 0; k < NumConv; k++) begin
      for (int sel = 0; sel < NumInputs; sel++) input_source[k][sel] = -1;
    end
  end

  // ===========================================================================
  // Reference arithmetic
  // ===========================================================================

  int clamps_seen = 0;

  function automatic longint floor_div(longint numerator, longint denominator);
    longint quotient;
    quotient = numerator / denominator;
    if (numerator % denominator != 0 && (numerator < 0) != (denominator < 0)) quotient--;
    return quotient;
  endfunction

  function automatic int calibrate(int mean, int source);
    longint difference;
    longint product;
    longint rounded;
    difference = longint'(mean) - longint'(cal_offset[source]);
    product    = difference * longint'(cal_gain[source]);
    rounded    = floor_div(product + 8192, 16384);
    if (rounded < 0) begin
      clamps_seen++;
      return 0;
    end
    if (rounded > AdcMax) begin
      clamps_seen++;
      return AdcMax;
    end
    return int'(rounded);
  endfunction

  // Codes delivered on each input, taken in order by the results
  int conv_codes[NumConv][NumInputs][$];

  function automatic int expected_sample(int source, string what);
    int k;
    int sel;
    int count;
    int sum;
    int mean;
    k     = route_conv[source];
    sel   = route_mux[source];
    count = 1 << route_avg[source];
    if (conv_codes[k][sel].size() < count) begin
      fail($sformatf("%s: result with %0d conversions of converter %0d input %0d, needs %0d", what,
                     conv_codes[k][sel].size(), k, sel, count));
    end
    sum = 0;
    for (int i = 0; i < count; i++) sum += conv_codes[k][sel].pop_front();
    mean = (sum + count / 2) >> route_avg[source];
    return calibrate(mean, source);
  endfunction

  // ===========================================================================
  // Start from unknown state
  // ===========================================================================

  // rst_ni falls at 0.5 ns. The flop outputs are read before that, once the
  // inputs of time zero have settled and before the first clock edge.
  initial begin
    #0.25;
    if (!$isunknown(pready_o) || !$isunknown(lock_rsp_valid_o) || !$isunknown(safe_valid_o) ||
        !$isunknown(irq_o)) begin
      fail($sformatf("pready %b lock_rsp_valid %b safe_valid %b irq %b known before reset",
                     pready_o, lock_rsp_valid_o, safe_valid_o, irq_o));
    end
  end

  // ===========================================================================
  // Outputs known from the release of reset
  // ===========================================================================

  // Read just before each rising edge, where lock_req_ready_o has settled
  longint checked      = 0;
  longint unknown      = 0;
  longint data_checked = 0;
  longint data_unknown = 0;

  always @(negedge clk_i) begin
    #1.0;
    if (released) begin
      checked++;
      if ($isunknown({pready_o, pslverr_o, lock_req_ready_o, lock_rsp_valid_o, lock_rsp_error_o,
                      safe_valid_o, safe_error_o, conv_start_o, conv_abort_o, irq_o})) begin
        unknown++;
        fail($sformatf({"control output unknown: pready %b pslverr %b lock_req_ready %b ",
                        "lock_rsp_valid %b lock_rsp_error %b safe_valid %b safe_error %b ",
                        "start %b abort %b irq %b"},
                       pready_o, pslverr_o, lock_req_ready_o, lock_rsp_valid_o, lock_rsp_error_o,
                       safe_valid_o, safe_error_o, conv_start_o, conv_abort_o, irq_o));
      end
      data_checked++;
      if ($isunknown(conv_sel_o)) begin
        data_unknown++;
        fail($sformatf("conv_sel_o %h unknown", conv_sel_o));
      end
      if (psel_i && penable_i && !pwrite_i && pready_o && $isunknown(prdata_o)) begin
        data_unknown++;
        fail($sformatf("prdata_o %h unknown in a completed read of %h", prdata_o, paddr_i));
      end
      if (lock_rsp_valid_o && $isunknown({lock_rsp_tag_o, lock_rsp_data_o})) begin
        data_unknown++;
        fail($sformatf("lock response tag %h data %h unknown while valid", lock_rsp_tag_o,
                       lock_rsp_data_o));
      end
      if (safe_valid_o && $isunknown({safe_laser_o, safe_kind_o, safe_data_o})) begin
        data_unknown++;
        fail($sformatf("safety sample laser %h kind %b data %h unknown while valid", safe_laser_o,
                       safe_kind_o, safe_data_o));
      end
    end
  end

  // ===========================================================================
  // Converter models
  // ===========================================================================

  // Each converter ends a conversion conv_time cycles after its start, except
  // on the stalled input, where it never ends and waits for the abort
  bit     conv_busy    [NumConv];
  bit     conv_stalled [NumConv];
  longint conv_started [NumConv];
  longint conv_end_at  [NumConv];
  int     conv_sel_at  [NumConv];
  int     conv_value   [NumConv];
  int     conv_index   [NumConv][NumInputs];
  int     sel_now      [NumConv];
  longint sel_changed  [NumConv];
  longint last_start   [NumConv];
  longint quiet_until  [NumConv];
  int     conv_starts  [NumConv];
  int     conv_aborts  [NumConv];
  longint abort_cycle  [NumConv];
  bit     starts_barred = 1'b0;

  initial begin
    for (int k = 0; k < NumConv; k++) begin
      conv_busy[k]   = 1'b0;
      sel_now[k]     = 0;
      sel_changed[k] = -1;
      last_start[k]  = -1;
      quiet_until[k] = 0;
      conv_starts[k] = 0;
      conv_aborts[k] = 0;
      for (int sel = 0; sel < NumInputs; sel++) conv_index[k][sel] = 0;
    end
  end

  always @(negedge clk_i) begin
    for (int k = 0; k < NumConv; k++) begin
      logic [MuxW-1:0] sel;
      conv_eoc_i[k]               = 1'b0;
      conv_data_i[k*AdcW +: AdcW] = '0;
      if (!released) continue;
      sel = conv_sel_o[k*MuxW +: MuxW];

      // Select
      if (!$isunknown(sel) && int'(sel) != sel_now[k]) begin
        if (conv_busy[k]) begin
          fail($sformatf("conv_sel_o of converter %0d changed from %0d to %0d during a conversion",
                         k, sel_now[k], sel));
        end
        sel_now[k]     = int'(sel);
        sel_changed[k] = cycle;
      end

      // Abort
      if (conv_abort_o[k] === 1'b1) begin
        checks++;
        if (!conv_busy[k] || !conv_stalled[k]) begin
          fail($sformatf("conv_abort_o of converter %0d with no conversion overdue", k));
        end
        if (cycle != conv_started[k] + window_max(k) + 1) begin
          fail($sformatf("conv_abort_o of converter %0d %0d cycles after its start, expected %0d", k,
                         cycle - conv_started[k], window_max(k) + 1));
        end
        conv_busy[k]   = 1'b0;
        quiet_until[k] = conv_started[k] + 2 * window_max(k) + 2;
        abort_cycle[k] = cycle;
        conv_aborts[k]++;
      end

      // Start
      if (conv_start_o[k] === 1'b1) begin
        checks++;
        if (starts_barred) fail($sformatf("conv_start_o of converter %0d with no job", k));
        if (conv_busy[k]) fail($sformatf("conv_start_o of converter %0d during a conversion", k));
        if (cycle < first_cycle + window_max(k)) begin
          fail($sformatf("conv_start_o of converter %0d %0d cycles out of reset, inside the quiet period",
                         k, cycle - first_cycle));
        end
        if (cycle < quiet_until[k]) begin
          fail($sformatf("conv_start_o of converter %0d %0d cycles before its quiet period ends", k,
                         quiet_until[k] - cycle));
        end
        if (sel_changed[k] > last_start[k] && cycle - sel_changed[k] < Settle) begin
          fail($sformatf("conv_start_o of converter %0d %0d cycles after its select changed, SETTLE is %0d",
                         k, cycle - sel_changed[k], Settle));
        end
        if (input_source[k][sel_now[k]] < 0) begin
          fail($sformatf("conv_start_o of converter %0d on input %0d, which no source is routed to", k,
                         sel_now[k]));
        end
        conv_busy[k]    = 1'b1;
        conv_stalled[k] = k == StallConv && sel_now[k] == StallMux;
        conv_started[k] = cycle;
        conv_end_at[k]  = cycle + conv_time(k);
        conv_sel_at[k]  = sel_now[k];
        conv_value[k]   = sample_value(k, sel_now[k], conv_index[k][sel_now[k]]);
        conv_index[k][sel_now[k]]++;
        last_start[k] = cycle;
        conv_starts[k]++;
      end

      // End of conversion
      if (conv_busy[k] && !conv_stalled[k] && cycle == conv_end_at[k]) begin
        conv_eoc_i[k]               = 1'b1;
        conv_data_i[k*AdcW +: AdcW] = AdcW'(conv_value[k]);
        conv_codes[k][conv_sel_at[k]].push_back(conv_value[k]);
        conv_busy[k] = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Lock client
  // ===========================================================================

  // One request of a channel outstanding at a time, tagged as the
  // wavelength-lock controller tags it, channel in 7:2 and a count in 1:0
  typedef struct {
    int         chan;
    logic [7:0] tag;
  } request_t;

  request_t to_send[$];
  bit       presenting       = 1'b0;
  bit       lock_traffic     = 1'b0;
  bit       chan_live  [64];
  int       chan_count [64];
  bit       tag_open   [256];
  longint   tag_sent_at[256];
  int       lock_sent        = 0;
  int       lock_answered    = 0;
  int       lock_errors_seen = 0;

  function automatic void lock_issue(int chan);
    request_t request;
    request.chan = chan;
    request.tag  = {6'(chan), 2'(chan_count[chan])};
    chan_count[chan]++;
    chan_live[chan] = 1'b1;
    to_send.push_back(request);
  endfunction

  task automatic lock_channel(int chan, int gap);
    while (lock_traffic) begin
      lock_issue(chan);
      wait (!chan_live[chan]);
      repeat (gap) @(negedge clk_i);
    end
  endtask

  function automatic int lock_pending();
    int count;
    count = to_send.size();
    for (int tag = 0; tag < 256; tag++) count += tag_open[tag];
    return count;
  endfunction

  // Valid rises at a falling edge and holds its channel and tag until a
  // rising edge finds ready high
  always @(negedge clk_i) begin
    if (!presenting && released && to_send.size() != 0) begin
      lock_req_valid_i = 1'b1;
      lock_req_chan_i  = 6'(to_send[0].chan);
      lock_req_tag_i   = to_send[0].tag;
      presenting       = 1'b1;
    end else if (!presenting) begin
      lock_req_valid_i = 1'b0;
      lock_req_chan_i  = '0;
      lock_req_tag_i   = '0;
    end
    #1.0;
    if (presenting && lock_req_ready_o === 1'b1) begin
      tag_open[lock_req_tag_i]    = 1'b1;
      tag_sent_at[lock_req_tag_i] = cycle;
      void'(to_send.pop_front());
      presenting = 1'b0;
      lock_sent++;
    end
  end

  // ===========================================================================
  // Response and sample checks
  // ===========================================================================

  int entry_count[ScanLength];
  int safe_samples     = 0;
  int scan_errors_seen = 0;
  bit results_barred   = 1'b0;

  function automatic void check_lock_response();
    int    tag;
    int    chan;
    bit    error;
    int    data;
    string what;
    tag  = int'(lock_rsp_tag_o);
    chan = tag >> 2;
    what = $sformatf("lock response of channel %0d tag %h", chan, tag);
    if (results_barred || !tag_open[tag]) fail($sformatf("%s with no request open", what));
    tag_open[tag]   = 1'b0;
    chan_live[chan] = 1'b0;
    lock_answered++;
    if (chan >= NumChannels || !route_en[chan] ||
        (route_conv[chan] == StallConv && route_mux[chan] == StallMux)) begin
      error = 1'b1;
      data  = 0;
    end else begin
      error = 1'b0;
      data  = expected_sample(chan, what);
    end
    if (chan == StallChan) begin
      expect_true(conv_aborts[StallConv] == 1 && cycle - abort_cycle[StallConv] <= NumConv + 11,
                  $sformatf("%s %0d cycles after the abort, allowed %0d", what,
                            cycle - abort_cycle[StallConv], NumConv + 11));
    end
    expect_equal(32'(lock_rsp_error_o), 32'(error), $sformatf("error flag of the %s", what));
    expect_equal(32'(lock_rsp_data_o), 32'(data), $sformatf("data of the %s", what));
    if (error) lock_errors_seen++;
  endfunction

  function automatic void check_safety_sample();
    int    laser;
    int    kind;
    int    entry;
    int    source;
    bit    error;
    int    data;
    int    fewest;
    int    most;
    string what;
    laser = int'(safe_laser_o);
    kind  = int'(safe_kind_o);
    what  = $sformatf("safety sample of laser %0d %s", laser, kind ? "CURRENT" : "POWER");
    entry = -1;
    for (int i = 0; i < ScanLength; i++) begin
      if (scan_laser[i] == laser && scan_kind[i] == kind) entry = i;
    end
    if (results_barred || entry < 0) fail($sformatf("%s, which no scan entry of the pass asks for", what));

    // Passes do not overlap, so no entry runs a pass ahead of another
    entry_count[entry]++;
    safe_samples++;
    fewest = entry_count[0];
    most   = entry_count[0];
    for (int i = 1; i < ScanLength; i++) begin
      if (entry_count[i] < fewest) fewest = entry_count[i];
      if (entry_count[i] > most) most = entry_count[i];
    end
    expect_true(most - fewest <= 1, $sformatf("%s is sample %0d of its entry, another entry has %0d",
                                              what, entry_count[entry], fewest));

    source = (kind ? 128 : 64) + laser;
    if (laser >= NumLasers || !route_en[source]) begin
      error = 1'b1;
      data  = 0;
    end else begin
      error = 1'b0;
      data  = expected_sample(source, what);
    end
    expect_equal(32'(safe_error_o), 32'(error), $sformatf("error flag of the %s", what));
    expect_equal(32'(safe_data_o), 32'(data), $sformatf("data of the %s", what));
    if (error) scan_errors_seen++;
  endfunction

  always @(negedge clk_i) begin
    if (released) begin
      if (lock_rsp_valid_o === 1'b1 && safe_valid_o === 1'b1) begin
        fail("lock_rsp_valid_o and safe_valid_o high in one cycle");
      end
      if (lock_rsp_valid_o === 1'b1) check_lock_response();
      if (safe_valid_o === 1'b1) check_safety_sample();
      for (int tag = 0; tag < 256; tag++) begin
        if (tag_open[tag] && cycle - tag_sent_at[tag] > ResponseLimit) begin
          fail($sformatf("lock request tag %h has had no response for %0d cycles", tag, ResponseLimit));
        end
      end
    end
  end

  // ===========================================================================
  // APB master
  // ===========================================================================

  // Requests change at falling edges, and pready_o is read just before each
  // rising edge of the access phase
  longint setup_cycle;

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error, output int waits);
    @(negedge clk_i);
    setup_cycle = cycle;
    psel_i    = 1'b1;
    penable_i = 1'b0;
    pwrite_i  = write;
    paddr_i   = addr;
    pwdata_i  = write ? wdata : '0;
    pstrb_i   = write ? 4'hF : 4'h0;
    @(negedge clk_i);
    penable_i = 1'b1;
    waits     = 0;
    forever begin
      #1.0;
      if (pready_o === 1'b1) break;
      waits++;
      if (waits > 64) fail($sformatf("APB access of %h has had no pready_o for 64 cycles", addr));
      @(negedge clk_i);
    end
    rdata = prdata_o;
    error = pslverr_o;
    @(negedge clk_i);
    psel_i    = 1'b0;
    penable_i = 1'b0;
    pwrite_i  = 1'b0;
  endtask

  // Registers and the route and scan windows answer without wait states,
  // calibration reads within NumConv + 2
  function automatic int wait_limit(logic [11:0] addr, bit write);
    return (addr >= 12'h800 && !write) ? NumConv + 2 : 0;
  endfunction

  task automatic write_expect(input logic [11:0] addr, input logic [31:0] data, input bit refused);
    logic [31:0] rdata;
    logic        error;
    int          waits;
    apb_access(1'b1, addr, data, rdata, error, waits);
    expect_equal(32'(error), 32'(refused), $sformatf("pslverr_o of the write of %h to %h", data, addr));
    expect_true(waits <= wait_limit(addr, 1'b1),
                $sformatf("write of %h took %0d wait states", addr, waits));
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    write_expect(addr, data, 1'b0);
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic error;
    int   waits;
    apb_access(1'b0, addr, '0, data, error, waits);
    expect_equal(32'(error), 32'd0, $sformatf("pslverr_o of the read of %h", addr));
    expect_true(waits <= wait_limit(addr, 1'b0),
                $sformatf("read of %h took %0d wait states", addr, waits));
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    reg_read(addr, data);
    expect_equal(data, expected, what);
  endtask

  // ===========================================================================
  // Register steps
  // ===========================================================================

  task automatic set_route(int source, bit enable, int k, int sel, int avg);
    logic [31:0] word;
    word = (32'(avg) << 16) | (32'(sel) << 8) | (32'(k) << 4) | 32'(enable);
    reg_write(route_addr(source), word);
    expect_read(route_addr(source), word, $sformatf("route entry of source %0d", source));
    route_en[source]   = enable;
    route_conv[source] = k;
    route_mux[source]  = sel;
    route_avg[source]  = avg;
    if (enable) input_source[k][sel] = source;
  endtask

  task automatic set_cal(int source, int offset, int gain);
    logic [31:0] word;
    word = {16'(gain), 16'(offset)};
    reg_write(cal_addr(source), word);
    expect_read(cal_addr(source), word, $sformatf("calibration entry of source %0d", source));
    cal_offset[source] = offset;
    cal_gain[source]   = gain;
  endtask

  task automatic set_scan(int index, int laser, bit kind);
    reg_write(scan_addr(index), (32'(kind) << 8) | 32'(laser));
    scan_laser[index] = laser;
    scan_kind[index]  = kind;
  endtask

  // Reads STATUS until its bits under mask equal want. last_setup is the
  // setup cycle of the last read that did not match.
  longint last_setup;

  task automatic poll_status(logic [31:0] mask, logic [31:0] want, int limit, string what,
                             output logic [31:0] status);
    longint start;
    last_setup = -1;
    start = cycle;
    do begin
      reg_read(StatusAddr, status);
      if ((status & mask) !== want) last_setup = setup_cycle;
      if (cycle - start > limit) fail($sformatf("STATUS %h after %0d cycles waiting for %s", status,
                                                cycle - start, what));
    end while ((status & mask) !== want);
  endtask

  task automatic wait_until(ref bit condition, input int limit, input string what);
    longint start;
    start = cycle;
    while (!condition) begin
      @(negedge clk_i);
      if (cycle - start > limit) fail($sformatf("%s not reached in %0d cycles", what, limit));
    end
  endtask

  // ===========================================================================
  // Directed test
  // ===========================================================================

  logic [31:0] status;
  logic [31:0] events;
  longint      run_cycle;
  bit          done;
  int          passes_done;

  initial begin
    rst_ni           = 1'b1;
    paddr_i          = '0;
    psel_i           = 1'b0;
    penable_i        = 1'b0;
    pwrite_i         = 1'b0;
    pwdata_i         = '0;
    pstrb_i          = '0;
    pprot_i          = '0;
    lock_req_valid_i = 1'b0;
    lock_req_chan_i  = '0;
    lock_req_tag_i   = '0;
    conv_eoc_i       = '0;
    conv_data_i      = '0;

    // Reset across 20 cycles, with the reset values checked halfway
    #0.5 rst_ni = 1'b0;
    repeat (10) @(negedge clk_i);
    expect_equal(32'({lock_req_ready_o, pready_o, lock_rsp_valid_o, safe_valid_o, conv_start_o,
                      conv_abort_o, irq_o}), 32'd0, "valid, ready, start, abort and irq outputs in reset");
    expect_equal(32'(conv_sel_o), 32'd0, "conv_sel_o in reset");
    repeat (10) @(negedge clk_i);
    rst_ni      = 1'b1;
    first_cycle = cycle + 3;
    released    = 1'b1;
    repeat (10) @(negedge clk_i);

    // Calibration table initialization
    expect_read(StatusAddr, StatusIdle | StatusInit, "STATUS at the start of initialization");
    write_expect(CtrlAddr, 32'd1, 1'b1);
    expect_read(CtrlAddr, 32'd0, "CTRL after a refused RUN during initialization");
    poll_status(StatusInit, 32'd0, 400, "INIT to fall", status);
    expect_equal(status, StatusIdle, "STATUS after initialization");
    expect_true(last_setup - first_cycle >= 248,
                $sformatf("STATUS.INIT last seen high %0d cycles out of reset, expected high for 256",
                          last_setup - first_cycle));

    // Identification
    expect_read(IdAddr, IdValue, "ID");
    expect_read(BuildAddr, BuildValue, "BUILD");
    expect_read(BuildDepthAddr, BuildDepthValue, "BUILD_DEPTH");
    expect_read(cal_addr(200), CalReset, "calibration entry 200 after initialization");

    // Converter windows and settling
    for (int k = 0; k < NumConv; k++) begin
      if (k == ResetWindowConv) continue;
      reg_write(conv_min_addr(k), ConvMin);
      reg_write(conv_max_addr(k), ConvMax);
      expect_read(conv_max_addr(k), ConvMax, $sformatf("CONV_MAX of converter %0d", k));
    end
    expect_read(conv_min_addr(ResetWindowConv), ConvMinReset, "CONV_MIN of converter 2 at reset");
    expect_read(conv_max_addr(ResetWindowConv), ConvMaxReset, "CONV_MAX of converter 2 at reset");
    reg_write(SettleAddr, Settle);

    // Lock channel routes, every converter used, one disabled and one on
    // the stalled input
    set_route(0, 1'b1, 0, 1, 0);
    set_route(1, 1'b1, 1, 2, 1);
    set_route(2, 1'b1, 2, 3, 2);
    set_route(3, 1'b1, 3, 4, 0);
    set_route(10, 1'b1, 0, 5, 3);
    set_route(RefusedChan, 1'b0, 1, 6, 0);
    set_route(StallChan, 1'b1, StallConv, StallMux, 0);

    // Laser POWER (64 + L) and CURRENT (128 + L) routes
    set_route(64 + 0, 1'b1, 0, 8, 0);
    set_route(128 + 0, 1'b1, 1, 9, 1);
    set_route(64 + 3, 1'b1, 2, 10, 0);
    set_route(128 + 5, 1'b1, 3, 25, 2);
    set_route(64 + 12, 1'b1, 1, 12, 0);
    set_route(64 + 1, 1'b1, 2, 13, 0);

    // Calibration: gains of 1.25, 0.833, 0.75, 1.016 and 3.0, offsets of
    // both signs. Channel 3 and CURRENT of laser 5 clamp low and high.
    set_cal(1, 100, 32'h5000);
    set_cal(2, -37, 32'h3555);
    set_cal(3, 1000, 32'h4000);
    set_cal(10, -200, 32'h4000);
    set_cal(64 + 0, -50, 32'h3000);
    set_cal(128 + 0, 5, 32'h4100);
    set_cal(128 + 5, 0, 32'hC000);

    // Scan list of six entries, one of a laser that is not present. Entry 6
    // lies past SCAN_LENGTH and must never be converted.
    set_scan(0, 0, 1'b0);
    set_scan(1, 0, 1'b1);
    set_scan(2, 3, 1'b0);
    set_scan(3, 5, 1'b1);
    set_scan(4, 20, 1'b0);
    set_scan(5, 12, 1'b0);
    set_scan(6, 1, 1'b0);
    expect_read(scan_addr(3), 32'h0000_0105, "scan list entry 3");
    reg_write(ScanLengthAddr, ScanLength);
    reg_write(ScanPeriodAddr, ScanPeriod);
    reg_write(IrqEnableAddr, 32'd1 << StallConv);
    expect_read(StatusAddr, StatusIdle, "STATUS before RUN");

    // Run with lock traffic on five channels, plus one refused request and
    // one that times out
    reg_write(CtrlAddr, 32'd1);
    reg_write(ScanCtrlAddr, 32'd1);
    run_cycle    = cycle;
    lock_traffic = 1'b1;
    lock_issue(RefusedChan);
    lock_issue(StallChan);
    fork
      lock_channel(0, 3);
      lock_channel(1, 5);
      lock_channel(2, 7);
      lock_channel(3, 4);
      lock_channel(10, 6);
    join_none

    // Refused configuration write and calibration reads while running
    write_expect(SettleAddr, 32'd9, 1'b1);
    expect_read(SettleAddr, Settle, "SETTLE after a refused write while running");
    repeat (20) begin
      expect_read(cal_addr(1), {16'h5000, 16'd100}, "calibration entry 1 while running");
      expect_read(cal_addr(128 + 5), {16'hC000, 16'd0}, "calibration entry 133 while running");
      repeat (37) @(negedge clk_i);
    end

    // Passes until every entry has Passes samples and both directed requests
    // have their responses
    done = 1'b0;
    fork
      begin
        forever begin
          @(negedge clk_i);
          passes_done = entry_count[0];
          for (int i = 1; i < ScanLength; i++) begin
            if (entry_count[i] < passes_done) passes_done = entry_count[i];
          end
          if (passes_done >= Passes && !chan_live[RefusedChan] && !chan_live[StallChan]) begin
            done = 1'b1;
            break;
          end
        end
      end
    join_none
    wait_until(done, Passes * ScanPeriod + 8000, $sformatf("%0d passes", Passes));
    expect_equal(32'(irq_o), 32'd1, "irq_o after the timeout of converter 3");

    // Stop the lock client, then the scan and the block
    lock_traffic = 1'b0;
    begin
      longint start;
      start = cycle;
      while (lock_pending() != 0 || presenting) begin
        @(negedge clk_i);
        if (cycle - start > 4000) fail($sformatf("%0d lock requests still open", lock_pending()));
      end
    end
    reg_write(ScanCtrlAddr, 32'd0);
    reg_write(CtrlAddr, 32'd0);
    poll_status(StatusIdle, StatusIdle, 2000, "IDLE after RUN cleared", status);
    repeat (8) @(negedge clk_i);
    starts_barred  = 1'b1;
    results_barred = 1'b1;
    expect_read(StatusAddr, StatusIdle, "STATUS after stopping");

    // Counters and events against what the testbench saw
    expect_read(TimeoutsAddr, 32'd1, "TIMEOUTS");
    expect_read(SpuriousAddr, 32'd0, "SPURIOUS_ENDS");
    expect_read(OverrunsAddr, 32'd0, "OVERRUNS");
    expect_read(ParityErrsAddr, 32'd0, "PARITY_ERRORS");
    expect_read(LockErrorsAddr, lock_errors_seen, "LOCK_ERRORS");
    expect_read(ScanErrorsAddr, scan_errors_seen, "SCAN_ERRORS");
    expect_read(ClampsAddr, clamps_seen, "CLAMPS");
    events = (32'd1 << StallConv) | (32'd1 << EvLockError) | (32'd1 << EvScanError);
    expect_read(EventsAddr, events, "EVENTS");
    expect_read(IrqPendingAddr, 32'd1 << StallConv, "IRQ_PENDING");
    expect_equal(32'(irq_o), 32'd1, "irq_o with TIMEOUT of converter 3 pending");
    reg_write(EventsAddr, events);
    expect_read(EventsAddr, 32'd0, "EVENTS after the clear");
    repeat (4) @(negedge clk_i);
    expect_equal(32'(irq_o), 32'd0, "irq_o after the events were cleared");

    // Every conversion was taken by exactly one result
    for (int k = 0; k < NumConv; k++) begin
      expect_true(conv_starts[k] > 0, $sformatf("converter %0d made no conversion", k));
      expect_equal(32'(conv_aborts[k]), 32'(k == StallConv), $sformatf("aborts of converter %0d", k));
      for (int sel = 0; sel < NumInputs; sel++) begin
        expect_true(conv_codes[k][sel].size() == 0,
                    $sformatf("%0d conversions of converter %0d input %0d not delivered",
                              conv_codes[k][sel].size(), k, sel));
      end
    end
    expect_equal(32'(lock_answered), 32'(lock_sent), "lock responses");
    expect_true(lock_errors_seen == 2, $sformatf("%0d lock error responses, expected 2", lock_errors_seen));

    // Quiet outputs while idle
    repeat (300) @(negedge clk_i);

    $display("NOTE    %0d checks, %0d lock responses, %0d safety samples in %0d passes, %0d clamped",
             checks, lock_answered, safe_samples, passes_done, clamps_seen);
    $display("NOTE    conversions per converter %0d %0d %0d %0d, %0d cycles from RUN, %0d in all",
             conv_starts[0], conv_starts[1], conv_starts[2], conv_starts[3], cycle - run_cycle, cycle);
    if (checks > 0 && unknown == 0 && data_unknown == 0) begin
      $display("TEST PASSED");
    end else begin
      fail("no check made");
    end
    $finish;
  end

  final begin
    $display("NOTE    control outputs checked on %0d cycles after reset, unknown on %0d", checked,
             unknown);
    $display("NOTE    data outputs checked on %0d cycles after reset, unknown on %0d", data_checked,
             data_unknown);
  end

endmodule
