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
bit cal_good[256];
int random_length;
int random_period;
bit random_scan;
bit random_usable;
int random_fail_limit;
longint random_list_samples;

// Error-heavy traffic (+ERRORS=heavy) in place of the balanced traffic
bit random_heavy;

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
    cal_good[src] = pick < 96;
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

// A source whose conversions give good samples
function automatic bit source_good(int src);
  return route_good[src] && cal_good[src];
endfunction

// A scan list of random entries, with a period that is ample or, now and
// then, too short for the pass or zero. One list in eight takes any laser and
// kind, now and then a laser that is not present, and the others take only
// sources that give good samples. Only a list of such entries gets a short or
// zero period, because error entries end at once and passes of them back to
// back would give errors far faster than the converters give samples. The
// heavy traffic takes any laser and kind in every list, a missing laser in
// one entry in five, and gives any list a short or zero period. With one
// laser and good routes, one missing laser in twenty would leave most lists
// without an error entry.
task automatic random_scan_list();
  int passes_time;
  bit usable;
  bit any;
  int good[$];
  for (int src = 64; src < 192; src++) if (source_present(src) && source_good(src)) good.push_back(src);
  random_length = 1 + $urandom_range((2 * NumLasers + 4 > 128) ? 127 : 2 * NumLasers + 3);
  any           = random_heavy || good.size() == 0 || $urandom_range(7) == 0;
  usable        = 1'b1;
  for (int i = 0; i < random_length; i++) begin
    int laser;
    bit kind;
    if (any) begin
      laser = $urandom_range(NumLasers - 1);
      kind  = 1'($urandom);
      if (NumLasers < 64 && $urandom_range(random_heavy ? 4 : 19) == 0) laser = NumLasers + $urandom_range(63 - NumLasers);
    end else begin
      int src;
      src   = good[$urandom_range(good.size() - 1)];
      laser = src % 64;
      kind  = src >= 128;
    end
    set_scan(i, laser, kind);
    if (laser >= NumLasers || !source_good(64 + 64 * kind + laser)) usable = 1'b0;
  end
  write_ok(RegScanLength, random_length);
  passes_time = (random_length / NumConv + 2) * 500;
  random_usable       = usable;
  random_list_samples = 0;
  if (random_heavy) usable = 1'b1;
  case ($urandom_range(5))
    0:       random_period = usable ? passes_time / 4 + 1 : passes_time * 2;
    1:       random_period = usable ? 0 : passes_time * 2;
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
  random_fail_limit = ($urandom_range(9) == 0) ? 0 : 2 + $urandom_range(6);
  write_ok(RegFailLimit, random_fail_limit);
  // No fault chance per conversion below FAIL_LIMIT 3 (random_fault)
  if (!random_heavy && random_fail_limit < 3) for (int k = 0; k < NumConv; k++) conv_fault_percent[k] = 0;
  write_ok(RegIrqEnable, $urandom);
  random_routes();
  random_cal();
  random_scan_list();
endtask

// Lock traffic: most channels whose route and calibration entry are good and
// at least one, now and then one whose requests end with errors, and a
// client timeout that is long or shorter than a stopped converter takes to
// fail. A refused request is answered at once and asked again after each
// gap, so such a channel requests on its own only in one draw of 32. Its
// requests come mostly in bursts instead (error_burst). The heavy traffic
// lets such a channel request on its own in one draw of two, and shortens
// the client timeout in one draw of three.
task automatic random_traffic();
  int good[$];
  int failing[$];
  for (int c = 0; c < 64; c++) begin
    lock_enable[c] = c < NumChannels && source_good(c) && $urandom_range(3) != 0;
    if (c < NumChannels && source_good(c)) good.push_back(c);
    else failing.push_back(c);
  end
  if (good.size() != 0) lock_enable[good[$urandom_range(good.size() - 1)]] = 1'b1;
  if (failing.size() != 0 && $urandom_range(random_heavy ? 1 : 31) == 0) begin
    lock_enable[failing[$urandom_range(failing.size() - 1)]] = 1'b1;
  end
  lock_gap_lo  = $urandom_range(50);
  lock_gap_hi  = lock_gap_lo + $urandom_range(400);
  lock_timeout = ($urandom_range(random_heavy ? 2 : 3) == 0) ? 200 + $urandom_range(1000) : 50_000;
endtask

// =============================================================================
// Random steps
// =============================================================================

// Counts of the random test
longint random_failed_entries;
longint random_restarts;
longint random_run_changes;
longint random_scan_changes;
longint random_resets;
longint random_reconfigs;
longint random_spurious_pulses;
longint random_error_bursts;

// FAILED entries as the model follows them, kept by a block at the end of
// the testbench. Each FAILED converter gets a restart wait, because its jobs
// end at once with errors and would soon outnumber the good results. With a
// zero scan period it ends a pass every few cycles, so the wait is shorter
// then. The heavy traffic has no restart wait, so a converter stays FAILED
// until a restart round or a new configuration.
longint random_failed_since[NumConv];
int     random_restart_wait[NumConv];
bit     random_failed_now[NumConv];

// Longest FAILED stretch while the rounds run, and samples of lists with
// error entries and a zero period, kept by the same block
bit     random_rounds_on;
longint random_failed_longest;
longint random_zero_error_samples;
longint random_zero_error_passes;

localparam int RandomFailedLongest = 2_000;

function automatic bit restart_due();
  bit due;
  due = 1'b0;
  if (random_heavy) return 1'b0;
  for (int k = 0; k < NumConv; k++) begin
    if (!random_failed_now[k]) continue;
    if (random_restart_wait[k] < 0) begin
      random_restart_wait[k] = (random_period == 0) ? 2 + $urandom_range(18) : 20 + $urandom_range(180);
    end
    if (cycle - random_failed_since[k] >= random_restart_wait[k]) due = 1'b1;
  end
  return due;
endfunction

// A wait that ends early when a FAILED converter is due for its restart
task automatic random_wait(int count);
  repeat (count) begin
    wait_cycles(1);
    if (restart_due()) break;
  end
endtask

// The fault kind that conversions have taken least, ties broken at random
function automatic conv_fault_e rarest_fault();
  conv_fault_e kinds[$];
  longint      least;
  least = -1;
  for (int kind = int'(FaultStop); kind <= int'(FaultSpuriousIn); kind++) begin
    if (least < 0 || conv_fault_taken[kind] < least) least = conv_fault_taken[kind];
  end
  for (int kind = int'(FaultStop); kind <= int'(FaultSpuriousIn); kind++) begin
    if (conv_fault_taken[kind] == least) kinds.push_back(conv_fault_e'(kind));
  end
  return kinds[$urandom_range(kinds.size() - 1)];
endfunction

// Faults of one converter. A fault on a conversion can fail two in a row (a
// late end falls in the quiet period after the abort), so a chance of a fault
// on each conversion is drawn only with FAIL_LIMIT 3 or more, and kept at 1
// or 2 %. Spurious ends between conversions fall in a quiet period of w_max
// cycles about once in eight. FAILED comes mostly from a stop of FAIL_LIMIT
// conversions or more. The heavy traffic draws runs of up to three faults,
// fault chances of up to 6 % at every FAIL_LIMIT, up to 200 spurious ends
// between conversions in 100,000 cycles and stops of 2 to 8 conversions.
task automatic random_fault();
  int k;
  int limit;
  int pick;
  k     = $urandom_range(NumConv - 1);
  limit = (random_fail_limit == 0) ? 1 : random_fail_limit;
  pick  = $urandom_range(7);

  // Heavy traffic
  if (random_heavy) begin
    case (pick)
      0: begin
        conv_fault[k]       = conv_fault_e'($urandom_range(int'(FaultSpuriousIn), int'(FaultStop)));
        conv_fault_count[k] = 1 + $urandom_range(2);
      end
      1: conv_fault_percent[k] = ($urandom_range(1) == 0) ? 0 : $urandom_range(6);
      2: conv_idle_end_rate[k] = ($urandom_range(1) == 0) ? 0 : $urandom_range(200);
      3: begin
        conv_spurious(k);
        random_spurious_pulses++;
      end
      4: begin
        conv_fault[k]       = FaultStop;
        conv_fault_count[k] = 2 + $urandom_range(6);
      end
      default: begin
        conv_fault[k]       = FaultIgnoreAbort;
        conv_fault_count[k] = 1;
      end
    endcase
    return;
  end

  // Balanced traffic
  case (pick)
    0: begin
      conv_fault[k]       = conv_fault_e'($urandom_range(int'(FaultSpuriousIn), int'(FaultStop)));
      conv_fault_count[k] = 1;
    end
    1, 7: begin
      conv_fault[k]       = rarest_fault();
      conv_fault_count[k] = 1;
    end
    2: conv_fault_percent[k] = ($urandom_range(1) == 0 || limit < 3) ? 0 : 1 + $urandom_range(1);
    3: conv_idle_end_rate[k] = ($urandom_range(1) == 0) ? 0 : 1 + $urandom_range(12_500 / window_max_tb[k]);
    4: begin
      conv_spurious(k);
      random_spurious_pulses++;
    end
    5: begin
      conv_fault[k]       = FaultIgnoreAbort;
      conv_fault_count[k] = 1;
    end
    default: begin
      conv_fault[k]       = FaultStop;
      conv_fault_count[k] = limit + $urandom_range(2);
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
  if (status[23:16] != 0) begin
    random_restarts += $countones(status[23:16]);
    write_ok(RegCommand, DataW'(status[23:16]) | DataW'($urandom_range(255)));
  end
endtask

task automatic run_pause();
  set_run(1'b0);
  wait_cycles($urandom_range(100));
  set_run(1'b1);
  random_run_changes += 2;
endtask

task automatic scan_pause();
  set_scan_run(1'b0);
  wait_cycles($urandom_range(300));
  set_scan_run(random_scan);
  random_scan_changes++;
endtask

// Requests of channels that the intake refuses or whose calibration entry
// fails parity, several back to back so that the error queue fills. EVENTS
// is then cleared eight times in a row while their responses leave, because
// with errors rare a random clear seldom meets the setting of an event.
task automatic error_burst();
  int failing[$];
  int count;
  bit error;
  for (int c = 0; c < 64; c++) if (!(c < NumChannels && source_good(c)) && !lock_live[c]) failing.push_back(c);
  failing.shuffle();
  count = 1 + $urandom_range(5);
  for (int i = 0; i < failing.size() && i < count; i++) lock_issue(failing[i]);
  repeat (8) reg_write(RegEvents, 32'hFFFF_FFFF, error);
  random_error_bursts++;
endtask

task automatic reconfigure();
  stop_and_drain(drain_limit());
  if ($urandom_range(1)) begin
    random_config();
    random_traffic();
  end else begin
    random_scan_list();
  end
  for (int k = 0; k < NumConv; k++) begin
    if (u_sb.conv_failed(k)) begin
      restart(k);
      random_restarts++;
    end
  end
  random_scan = $urandom_range(4) != 0;
  set_run(1'b1);
  set_scan_run(random_scan);
  lock_hold = 1'b0;
  random_run_changes += 2;
  random_reconfigs++;
endtask

// A reset with the traffic running, an access in the first cycle after it,
// and the configuration written again
task automatic reset_mid_traffic();
  logic [DataW-1:0] data;
  note("reset in mid-traffic");
  lock_hold = 1'b1;
  reset_block($urandom_range(8, 1));
  random_resets++;
  foreach (cal_good[src]) cal_good[src] = 1'b1;
  reg_read(RegStatus, data);
  wait_init();
  while (lock_port_chan.size() != 0) wait_cycles(1);
  wait_idle(2000);
  random_config();
  random_traffic();
  set_run(1'b1);
  set_scan_run(random_scan);
  lock_hold = 1'b0;
endtask

function automatic string share(longint part, longint whole);
  if (whole == 0) return "none";
  return $sformatf("%0.1f %%", 100.0 * real'(part) / real'(whole));
endfunction

// A fault round draws a fault with the chance NumConv / 4, and always at four
// converters or more, so that each converter meets about as many faults at
// every size. The heavy traffic draws a fault in every fault round. The scan
// runs from the start, so that every run has samples.
task automatic test_random(int count);
  int     reset_round;
  longint lock_all;
  longint lock_bad;
  longint safe_all;
  longint safe_bad;
  string  errors;
  if (!$value$plusargs("ERRORS=%s", errors)) errors = "balanced";
  if (errors != "balanced" && errors != "heavy") fail($sformatf("random: unknown traffic +ERRORS=%s", errors));
  random_heavy = errors == "heavy";
  foreach (cal_good[src]) cal_good[src] = 1'b1;
  wait_init();
  random_config();
  random_traffic();
  random_scan = 1'b1;
  set_run(1'b1);
  set_scan_run(random_scan);
  reset_round = $urandom_range(count - 1);

  random_rounds_on = 1'b1;
  for (int round = 0; round < count; round++) begin
    logic [DataW-1:0] data;
    if (round == reset_round) reset_mid_traffic();
    if (restart_due()) restart_failed();
    case ($urandom_range(99)) inside
      [0:39]:  random_wait(20 + $urandom_range(400));
      [40:51]: random_read();
      [52:59]: reg_read(cal_addr($urandom_range(255)), data);
      [60:62]: reg_write(RegEvents, $urandom, data[0]);
      [63:64]: reg_write(ReadAddrs[16 + $urandom_range(6)], 0, data[0]);
      [65:70]: if (random_heavy || $urandom_range(3) < NumConv) random_fault();
      [71:73]: run_pause();
      [74:76]: scan_pause();
      [77:84]: restart_failed();
      [85:88]: random_refused();
      [89:89]: reconfigure();
      [90:90]: for (int c = 0; c < NumChannels; c++) if (!lock_live[c] && $urandom_range(1)) lock_issue(c);
      [91:91]: error_burst();
      [92:93]: random_traffic();
      default: reg_write(RegIrqEnable, $urandom, data[0]);
    endcase
  end

  // FAILED stretches still open when the rounds end
  random_rounds_on = 1'b0;
  for (int k = 0; k < NumConv; k++) begin
    if (random_failed_now[k] && cycle - random_failed_since[k] > random_failed_longest) begin
      random_failed_longest = cycle - random_failed_since[k];
    end
  end

  // Figures of the whole run, once every owed result has been compared
  stop_and_drain(drain_limit());
  lock_all = u_sb.lock_responses();
  lock_bad = u_sb.lock_error_responses();
  safe_all = u_sb.safety_samples();
  safe_bad = u_sb.safety_error_samples();
  note($sformatf("random: %0d rounds, %0d lock requests, %0d safety samples, %0d spurious ends",
                 count, lock_sent, safe_count, u_sb.spurious_seen()));
  $display("SUMMARY random results: lock %0d good, %0d errors (%s good), safety %0d good, %0d errors (%s good)",
           lock_all - lock_bad, lock_bad, share(lock_all - lock_bad, lock_all),
           safe_all - safe_bad, safe_bad, share(safe_all - safe_bad, safe_all));
  $display("SUMMARY random faults taken: %0d stop, %0d late end, %0d ignored abort, %0d early end, %0d spurious in window, %0d none",
           conv_fault_taken[FaultStop], conv_fault_taken[FaultLateEnd],
           conv_fault_taken[FaultIgnoreAbort], conv_fault_taken[FaultEarlyEnd],
           conv_fault_taken[FaultSpuriousIn], conv_fault_taken[FaultNone]);
  $display("SUMMARY random ends driven: %0d single spurious ends, %0d ends between conversions",
           random_spurious_pulses, conv_idle_ends.sum());
  $display("SUMMARY random events: %0d FAILED, %0d restarts, %0d CTRL.RUN changes, %0d SCAN_CTRL.RUN pauses, %0d resets, %0d reconfigurations, %0d error bursts, %0d client timeouts",
           random_failed_entries, random_restarts, random_run_changes, random_scan_changes,
           random_resets, random_reconfigs, random_error_bursts, lock_timeouts);
  if (random_heavy) begin
    $display("SUMMARY random heavy errors: longest FAILED %0d cycles, %0d samples of lists with error entries at period 0, %0d passes of one such list",
             random_failed_longest, random_zero_error_samples, random_zero_error_passes);
  end

  expect_true(lock_all > 0, "random: no lock response was compared");
  expect_true(!random_scan || safe_all > 0 || random_length == 0, "random: no safety sample was compared");
  for (int kind = int'(FaultStop); kind <= int'(FaultSpuriousIn); kind++) begin
    conv_fault_e fault;
    fault = conv_fault_e'(kind);
    expect_true(conv_fault_taken[kind] > 0, $sformatf("random: no conversion took the fault %s", fault.name()));
  end
  expect_true(random_spurious_pulses + conv_idle_ends.sum() > 0, "random: no spurious end was driven");
  expect_true(random_failed_entries > 0, "random: no converter entered FAILED");
  expect_true(random_restarts > 0, "random: no FAILED converter was restarted");
  expect_true(random_run_changes > 0, "random: CTRL.RUN never changed");
  expect_true(random_resets > 0, "random: the block was never reset");

  // Error cases that only the heavy traffic must reach
  if (random_heavy) begin
    expect_true(random_failed_longest >= RandomFailedLongest,
                $sformatf("random: no converter stayed FAILED for %0d cycles under traffic (longest %0d)",
                          RandomFailedLongest, random_failed_longest));
    expect_true(random_zero_error_passes >= 2,
                "random: no pass of a list with error entries followed another at a zero scan period");
  end
endtask
