// =============================================================================
// mpsn_adcseq_tests.svh : Smoke and random sequencer tests
// =============================================================================

// =============================================================================
// Smoke
// =============================================================================

// One lock request and one scan pass on the standard routes
task automatic test_smoke();
  longint start;
  int     entries;
  wait_init();
  setup_standard(0, 16);
  write_ok(RegScanPeriod, 24'hFF_FFFF);
  entries = 2 * NumLasers;
  lock_issue(0);
  set_scan_run(1'b1);
  start = cycle;
  while (u_sb.lock_responses() < 1 || u_sb.safety_samples() < entries) begin
    wait_cycles(32);
    if (cycle - start > 20_000 + 400 * entries) begin
      fail($sformatf("smoke: %0d lock responses and %0d safety samples after %0d cycles",
                     u_sb.lock_responses(), u_sb.safety_samples(), cycle - start));
    end
  end
  set_scan_run(1'b0);
  expect_true(lock_answered == 1 && lock_answered_error == 0, "smoke: the lock request failed");
  expect_true(safe_count == entries && safe_error_count == 0,
              $sformatf("smoke: %0d safety samples, %0d with errors", safe_count, safe_error_count));
  for (int i = 0; i < entries && i < safe_log.size(); i++) begin
    expect_true(safe_log[i].error == 1'b0, $sformatf("smoke: sample %0d has the error flag", i));
  end
  read_counters();
endtask

task automatic read_counters();
  logic [DataW-1:0] data;
  reg_read(RegTimeouts, data);
  reg_read(RegSpurious, data);
  reg_read(RegOverruns, data);
  reg_read(RegParityErrs, data);
  reg_read(RegLockErrors, data);
  reg_read(RegScanErrors, data);
  reg_read(RegClamps, data);
  reg_read(RegEvents, data);
  reg_read(RegStatus, data);
endtask

// =============================================================================
// Random configuration
// =============================================================================

localparam logic [ApbAddrW-1:0] ReadAddrs[24] = '{
  RegId, RegBuild, RegBuildDepth, RegCtrl, RegStatus, RegCommand, RegParityFlip, RegScanCtrl,
  RegScanLength, RegScanPeriod, RegSettle, RegFailLimit, RegLockShare, RegEvents, RegIrqEnable,
  RegIrqPending, RegTimeouts, RegSpurious, RegOverruns, RegParityErrs, RegLockErrors,
  RegScanErrors, RegClamps, RegConvBase
};

bit route_good[192];
int random_length;
int random_period;
bit random_scan;

// Windows and conversion times of one converter: now and then conversions
// that end exactly at w_max, and a multiplexer slower than SETTLE
task automatic random_converter(int k);
  int wmin;
  int wmax;
  wmin = 20 + $urandom_range(20);
  wmax = wmin + 40 + $urandom_range(360);
  if ($urandom_range(9) == 0) set_window(k, $urandom_range(19), wmax);
  else set_window(k, wmin, wmax);
  wmin = window_min_tb[k];
  conv_time_lo[k] = wmin + $urandom_range(10);
  conv_time_hi[k] = conv_time_lo[k] + $urandom_range(40);
  if ($urandom_range(7) == 0) conv_time_hi[k] = window_max_tb[k];
  if (conv_time_hi[k] > window_max_tb[k]) conv_time_hi[k] = window_max_tb[k];
  conv_noise[k]  = real'($urandom_range(4));
  conv_offset[k] = real'($urandom_range(20)) - 10.0;
  conv_gain[k]   = 0.98 + 0.04 * real'($urandom_range(100)) / 100.0;
  mux_settle[k]  = 2 + $urandom_range(14);
endtask

// Routes of every present source, each converter's sources on inputs of
// their own. Some routes are disabled, name a missing converter or carry bad
// parity.
task automatic random_routes();
  int inputs[NumConv][$];
  for (int k = 0; k < NumConv; k++) begin
    inputs[k].delete();
    for (int m = 0; m < NumInputs; m++) inputs[k].push_back(m);
    inputs[k].shuffle();
  end
  for (int k = 0; k < NumConv; k++) for (int m = 0; m < NumInputs; m++) mux_wire[k][m] = -1;
  for (int src = 0; src < 192; src++) begin
    int  k;
    int  avg;
    int  pick;
    bit  enable;
    if (!source_present(src)) continue;
    k = $urandom_range(NumConv - 1);
    if (inputs[k].size() == 0) begin
      for (int j = 0; j < NumConv; j++) if (inputs[j].size() != 0) k = j;
    end
    pick   = $urandom_range(99);
    avg    = (pick < 40) ? 0 : (pick < 70) ? 1 : (pick < 90) ? 2 : 3;
    enable = $urandom_range(19) != 0;
    route_good[src] = 1'b0;
    if (inputs[k].size() == 0) begin
      set_route(src, 1'b0, k, 0, avg);
    end else if ($urandom_range(29) == 0) begin
      write_ok(RegParityFlip, 32'h1);
      set_route(src, enable, k, inputs[k].pop_front(), avg);
      write_ok(RegParityFlip, 32'h0);
    end else if (NumConv < 8 && $urandom_range(29) == 0) begin
      set_route(src, enable, NumConv + $urandom_range(7 - NumConv), $urandom_range(NumInputs - 1), avg);
    end else begin
      set_route(src, enable, k, inputs[k].pop_front(), avg);
      route_good[src] = enable;
    end
  end
endtask

// Calibration near identity, now and then at its extremes or with bad parity
task automatic random_cal();
  for (int src = 0; src < 192; src++) begin
    int pick;
    if (!source_present(src)) continue;
    pick = $urandom_range(99);
    if (pick < 40) continue;
    if (pick < 85) begin
      set_cal(src, $urandom_range(400) - 200, 'h4000 - 'h0CCC + $urandom_range('h1998));
    end else if (pick < 96) begin
      case ($urandom_range(5))
        0: set_cal(src, -1, 'h4000);
        1: set_cal(src, 'h7FFF, 'hFFFF);
        2: set_cal(src, -32768, 'hFFFF);
        3: set_cal(src, $urandom_range(AdcMax), 0);
        4: set_cal(src, -$urandom_range(AdcMax), 'h8000 + $urandom_range('h7FFF));
        default: set_cal(src, AdcMax, 'h4000);
      endcase
    end else begin
      write_ok(RegParityFlip, 32'h2);
      set_cal(src, $urandom_range(100), 'h4000);
      write_ok(RegParityFlip, 32'h0);
    end
  end
endtask

// A scan list of random entries, now and then a laser that is not present,
// with a period that is ample or, now and then, too short for the pass
task automatic random_scan_list();
  int passes_time;
  random_length = 1 + $urandom_range((2 * NumLasers + 4 > 128) ? 127 : 2 * NumLasers + 3);
  for (int i = 0; i < random_length; i++) begin
    int laser;
    laser = $urandom_range(NumLasers - 1);
    if (NumLasers < 64 && $urandom_range(19) == 0) laser = NumLasers + $urandom_range(63 - NumLasers);
    set_scan(i, laser, 1'($urandom));
  end
  write_ok(RegScanLength, random_length);
  passes_time = (random_length / NumConv + 2) * 500;
  case ($urandom_range(5))
    0:       random_period = passes_time / 4 + 1;
    1:       random_period = 0;
    default: random_period = passes_time * (2 + $urandom_range(3));
  endcase
  write_ok(RegScanPeriod, random_period);
endtask

// Now and then a source at the ends of the converter's range, so that means
// of zero and full scale meet the calibration extremes
task automatic random_sources();
  for (int src = 0; src < 192; src++) begin
    case ($urandom_range(19))
      0: source_set(src, 1.2 * real'(AdcMax));
      1: source_set(src, -0.1 * real'(AdcMax));
      default: ;
    endcase
  end
endtask

task automatic random_config();
  random_sources();
  for (int k = 0; k < NumConv; k++) random_converter(k);
  write_ok(RegSettle, $urandom_range(24));
  write_ok(RegLockShare, $urandom_range(3));
  write_ok(RegFailLimit, ($urandom_range(9) == 0) ? 0 : 2 + $urandom_range(6));
  write_ok(RegIrqEnable, $urandom);
  random_routes();
  random_cal();
  random_scan_list();
endtask

// Lock traffic: most channels with a good route, now and then one whose
// requests are refused, and a client timeout that is long or shorter than a
// stopped converter takes to fail. Refused requests are answered at once and
// asked again soon, so few of those channels request at all.
task automatic random_traffic();
  int refused[$];
  for (int c = 0; c < 64; c++) begin
    lock_enable[c] = c < NumChannels && route_good[c] && $urandom_range(3) != 0;
    if (!(c < NumChannels && route_good[c])) refused.push_back(c);
  end
  if (refused.size() != 0 && $urandom_range(1)) lock_enable[refused[$urandom_range(refused.size() - 1)]] = 1'b1;
  lock_gap_lo  = $urandom_range(50);
  lock_gap_hi  = lock_gap_lo + $urandom_range(400);
  lock_timeout = ($urandom_range(2) == 0) ? 200 + $urandom_range(1000) : 50_000;
endtask

// =============================================================================
// Random steps
// =============================================================================

task automatic random_fault();
  int k;
  k = $urandom_range(NumConv - 1);
  case ($urandom_range(7))
    0: begin
      conv_fault[k]       = conv_fault_e'($urandom_range(int'(FaultSpuriousIn), int'(FaultStop)));
      conv_fault_count[k] = 1 + $urandom_range(2);
    end
    1: conv_fault_percent[k] = ($urandom_range(1) == 0) ? 0 : $urandom_range(6);
    2: conv_idle_end_rate[k] = ($urandom_range(1) == 0) ? 0 : $urandom_range(200);
    3: conv_spurious(k);
    4: begin
      conv_fault[k]       = FaultStop;
      conv_fault_count[k] = 2 + $urandom_range(6);
    end
    default: begin
      conv_fault[k]       = FaultIgnoreAbort;
      conv_fault_count[k] = 1;
    end
  endcase
endtask

task automatic random_read();
  logic [DataW-1:0] data;
  case ($urandom_range(5))
    0, 1: reg_read(ReadAddrs[$urandom_range(23)], data);
    2:    reg_read(conv_max_addr($urandom_range(NumConv - 1)), data);
    3:    reg_read(route_addr($urandom_range(191)), data);
    4:    reg_read(scan_addr($urandom_range(127)), data);
    default: read_counters();
  endcase
endtask

// Writes that the block must refuse, or that may not act while it runs
task automatic random_refused();
  logic [DataW-1:0] data;
  bit               error;
  int               waits;
  case ($urandom_range(6))
    0: reg_write(RegSettle, $urandom_range(24), error);
    1: reg_write(RegStatus, $urandom, error);
    2: apb_access(1'b1, RegIrqEnable, $urandom, 4'($urandom_range(14)), data, error, waits);
    3: reg_write(ApbAddrW'($urandom), $urandom, error);
    4: reg_write(RegScanLength, 129 + $urandom_range(126), error);
    5: reg_write(route_addr($urandom_range(191)), $urandom, error);
    default: apb_access(1'b0, ApbAddrW'($urandom) | 12'h1, 0, 0, data, error, waits);
  endcase
endtask

task automatic restart_failed();
  logic [DataW-1:0] status;
  reg_read(RegStatus, status);
  if (status[23:16] != 0) write_ok(RegCommand, DataW'(status[23:16]) | DataW'($urandom_range(255)));
endtask

task automatic run_pause();
  set_run(1'b0);
  wait_cycles($urandom_range(300));
  set_run(1'b1);
endtask

task automatic scan_pause();
  set_scan_run(1'b0);
  wait_cycles($urandom_range(300));
  set_scan_run(random_scan);
endtask

task automatic reconfigure();
  stop_and_drain(drain_limit());
  if ($urandom_range(1)) random_config();
  else random_scan_list();
  for (int k = 0; k < NumConv; k++) if (u_sb.conv_failed(k)) restart(k);
  set_run(1'b1);
  set_scan_run(random_scan);
  lock_hold = 1'b0;
endtask

// A reset with the traffic running, an access in the first cycle after it,
// and the configuration written again
task automatic reset_mid_traffic();
  logic [DataW-1:0] data;
  note("reset in mid-traffic");
  lock_hold = 1'b1;
  reset_block($urandom_range(8, 1));
  reg_read(RegStatus, data);
  wait_init();
  while (lock_port_chan.size() != 0) wait_cycles(1);
  wait_idle(2000);
  random_config();
  set_run(1'b1);
  set_scan_run(random_scan);
  lock_hold = 1'b0;
endtask

task automatic test_random(int count);
  int reset_round;
  wait_init();
  random_config();
  random_traffic();
  random_scan = $urandom_range(4) != 0;
  set_run(1'b1);
  set_scan_run(random_scan);
  reset_round = $urandom_range(count - 1);

  for (int round = 0; round < count; round++) begin
    logic [DataW-1:0] data;
    if (round == reset_round) reset_mid_traffic();
    case ($urandom_range(99)) inside
      [0:39]:  wait_cycles(20 + $urandom_range(400));
      [40:51]: random_read();
      [52:59]: reg_read(cal_addr($urandom_range(255)), data);
      [60:62]: reg_write(RegEvents, $urandom, data[0]);
      [63:64]: reg_write(ReadAddrs[16 + $urandom_range(6)], 0, data[0]);
      [65:70]: random_fault();
      [71:73]: run_pause();
      [74:76]: scan_pause();
      [77:84]: restart_failed();
      [85:88]: random_refused();
      [89:89]: reconfigure();
      [90:91]: for (int c = 0; c < NumChannels; c++) if (!lock_live[c] && $urandom_range(1)) lock_issue(c);
      [92:93]: random_traffic();
      default: reg_write(RegIrqEnable, $urandom, data[0]);
    endcase
  end

  note($sformatf("random: %0d rounds, %0d lock requests, %0d safety samples, %0d spurious ends",
                 count, lock_sent, safe_count, u_sb.spurious_seen()));
  expect_true(u_sb.lock_responses() > 0, "random: no lock response was compared");
  expect_true(!random_scan || u_sb.safety_samples() > 0 || random_length == 0,
              "random: no safety sample was compared");
endtask
