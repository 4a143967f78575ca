// =============================================================================
// mpsn_adcseq_tests_directed.svh : Directed sequencer tests
// =============================================================================

// Sets found to 0 when no directed test has the name
task automatic run_directed(string name, output bit found);
  found = 1'b1;
  case (name)
    "lock_refusals":       test_lock_refusals();
    "lock_replace":        test_lock_replace();
    "scan_errors":         test_scan_errors();
    "early_end":           test_early_end();
    "timeout_abort":       test_timeout_abort();
    "quiet_end":           test_quiet_end();
    "idle_end":            test_idle_end();
    "fail_limit":          test_fail_limit();
    "failed_safety_first": test_failed_safety_first();
    "cal_parity":          test_cal_parity();
    "overrun":             test_overrun();
    "clamp":               test_clamp();
    "apb_refusals":        test_apb_refusals();
    "run_stop":            test_run_stop();
    "scan_stop":           test_scan_stop();
    "as01_scan_grouped":   test_as01_scan_grouped();
    "as02_cal_reads":      test_as02_cal_reads();
    "as03_stopped_conv":   test_as03_stopped_conv();
    "as04_late_ends":      test_as04_late_ends();
    "as05_cal_extremes":   test_as05_cal_extremes();
    "reset_mid":           test_reset_mid();
    "reset_first":         test_reset_first();
    "target_pipeline":     test_target_pipeline();
    "target_restart":      test_target_restart();
    "target_once":         test_target_once();
    "target_timeout":      test_target_timeout();
    "target_latency":      test_target_latency();
    "target_scan":         test_target_scan();
    "target_calibration":  test_target_calibration();
    "target_apb":          test_target_apb();
    "saturation":          test_saturation();
    "edges":               test_edges();
    "cal_formulas":        test_cal_formulas();
    default:               found = 1'b0;
  endcase
endtask

// =============================================================================
// Port watch
// =============================================================================

// Converter activity, newest first
longint watch_start     [NumConv];
longint watch_abort     [NumConv];
longint watch_eoc       [NumConv];
int     watch_start_sel [NumConv];
longint watch_starts    [NumConv];
longint watch_aborts    [NumConv];

// Lock requests and responses by tag
longint watch_tag_xfer  [256];
int     watch_tag_count [256];
longint watch_tag_rsp   [256];
bit     watch_tag_error [256];
int     watch_tag_data  [256];
int     watch_tag_open  [256];
int     watch_good      [64];
int     watch_bad       [64];
longint watch_first_xfer;
longint watch_xfers;
longint watch_rsps;

// Runs of lock_req_ready_o low out of reset
int     watch_ready_run;
int     watch_ready_worst;
longint watch_ready_low;

// Cycle logs of one converter's starts and ends, for the tests that ask
bit     log_on;
longint log_start [NumConv][$];
int     log_sel   [NumConv][$];
longint log_eoc   [NumConv][$];
longint log_abort [NumConv][$];

// Lock requests of the logged window, each with its response
typedef struct {
  int     chan;
  int     tag;
  longint xfer;
  longint rsp;
  bit     error;
  int     data;
} lock_log_t;

lock_log_t log_lock[$];

function automatic bit out_of_reset();
  return rst_ni === 1'b1 && cycle >= first_cycle;
endfunction

always @(posedge clk_i) begin
  if (out_of_reset()) begin
    for (int k = 0; k < NumConv; k++) begin
      if (conv_start_o[k] === 1'b1) begin
        watch_start[k]     = cycle;
        watch_start_sel[k] = int'(conv_sel_o[k]);
        watch_starts[k]++;
        if (log_on) begin
          log_start[k].push_back(cycle);
          log_sel[k].push_back(int'(conv_sel_o[k]));
        end
      end
      if (conv_abort_o[k] === 1'b1) begin
        watch_abort[k] = cycle;
        watch_aborts[k]++;
        if (log_on) log_abort[k].push_back(cycle);
      end
      if (conv_eoc_i[k] === 1'b1) begin
        watch_eoc[k] = cycle;
        if (log_on) log_eoc[k].push_back(cycle);
      end
    end
    if (lock_rsp_valid_o === 1'b1) begin
      int tag;
      tag = int'(lock_rsp_tag_o);
      if (watch_tag_open[tag] == 0) begin
        fail($sformatf("lock response with tag %02h, which has no request outstanding", tag));
      end
      watch_tag_open[tag]--;
      watch_tag_count[tag]++;
      watch_tag_rsp[tag]   = cycle;
      watch_tag_error[tag] = lock_rsp_error_o;
      watch_tag_data[tag]  = int'(lock_rsp_data_o);
      if (lock_rsp_error_o === 1'b1) watch_bad[tag >> 2]++;
      else watch_good[tag >> 2]++;
      watch_rsps++;
    end
    if (lock_req_valid_i === 1'b1 && lock_req_ready_o === 1'b1) begin
      int tag;
      tag = int'(lock_req_tag_i);
      watch_tag_open[tag]++;
      watch_tag_xfer[tag] = cycle;
      if (watch_first_xfer < first_cycle) watch_first_xfer = cycle;
      watch_xfers++;
    end
    if (lock_req_ready_o !== 1'b1) begin
      watch_ready_run++;
      watch_ready_low++;
      if (watch_ready_run > watch_ready_worst) watch_ready_worst = watch_ready_run;
    end else begin
      watch_ready_run = 0;
    end
  end else begin
    // A reset drops every job without a response
    foreach (watch_tag_open[t]) watch_tag_open[t] = 0;
    watch_ready_run = 0;
  end
end

always @(posedge clk_i) begin
  if (log_on && out_of_reset()) begin
    if (lock_rsp_valid_o === 1'b1) begin
      foreach (log_lock[i]) begin
        if (log_lock[i].tag == int'(lock_rsp_tag_o) && log_lock[i].rsp < 0) begin
          log_lock[i].rsp   = cycle;
          log_lock[i].error = lock_rsp_error_o === 1'b1;
          log_lock[i].data  = int'(lock_rsp_data_o);
          break;
        end
      end
    end
    if (lock_req_valid_i === 1'b1 && lock_req_ready_o === 1'b1) begin
      lock_log_t entry;
      entry.chan  = int'(lock_req_chan_i);
      entry.tag   = int'(lock_req_tag_i);
      entry.xfer  = cycle;
      entry.rsp   = -1;
      entry.error = 1'b0;
      entry.data  = 0;
      log_lock.push_back(entry);
    end
  end
end

task automatic log_clear();
  for (int k = 0; k < NumConv; k++) begin
    log_start[k].delete();
    log_sel[k].delete();
    log_eoc[k].delete();
    log_abort[k].delete();
  end
  log_lock.delete();
endtask

// =============================================================================
// Result latency watch
// =============================================================================

// Every end of conversion is a result of the source on the converter's
// select, so it is matched with the next output of that source. A result
// that was never pending beside another one is alone. A stall is a cycle
// with no output while a result that ended 10 or more cycles before waits.
bit     flow_on;
int     flow_src   [$];
longint flow_end   [$];
bit     flow_crowd [$];
longint flow_count;
longint flow_worst;
longint flow_alone_count;
longint flow_alone_worst;
longint flow_stalls;
longint flow_unmatched;
longint flow_outputs;
int     flow_run;
int     flow_run_best;

task automatic flow_reset();
  flow_src.delete();
  flow_end.delete();
  flow_crowd.delete();
  flow_count       = 0;
  flow_worst       = 0;
  flow_alone_count = 0;
  flow_alone_worst = 0;
  flow_stalls      = 0;
  flow_unmatched   = 0;
  flow_outputs     = 0;
  flow_run         = 0;
  flow_run_best    = 0;
endtask

function automatic void flow_output(int src);
  for (int i = 0; i < flow_src.size(); i++) begin
    if (flow_src[i] == src) begin
      longint latency;
      latency = cycle - flow_end[i];
      flow_count++;
      if (latency > flow_worst) flow_worst = latency;
      if (!flow_crowd[i]) begin
        flow_alone_count++;
        if (latency > flow_alone_worst) flow_alone_worst = latency;
      end
      flow_src.delete(i);
      flow_end.delete(i);
      flow_crowd.delete(i);
      return;
    end
  end
  flow_unmatched++;
endfunction

always @(posedge clk_i) begin
  if (flow_on && out_of_reset()) begin
    bit out;
    bit old;
    out = lock_rsp_valid_o === 1'b1 || safe_valid_o === 1'b1;
    old = 1'b0;
    foreach (flow_end[i]) if (flow_end[i] <= cycle - 10) old = 1'b1;
    if (old && !out) flow_stalls++;
    if (out) begin
      flow_outputs++;
      flow_run++;
      if (flow_run > flow_run_best) flow_run_best = flow_run;
    end else begin
      flow_run = 0;
    end
    if (lock_rsp_valid_o === 1'b1) flow_output(int'(lock_rsp_tag_o) >> 2);
    if (safe_valid_o === 1'b1) flow_output((safe_kind_o ? 128 : 64) + int'(safe_laser_o));
    for (int k = 0; k < NumConv; k++) begin
      if (conv_eoc_i[k] === 1'b1) begin
        if (flow_src.size() != 0) begin
          foreach (flow_crowd[i]) flow_crowd[i] = 1'b1;
        end
        flow_src.push_back(mux_wire[k][int'(conv_sel_o[k])]);
        flow_end.push_back(cycle);
        flow_crowd.push_back(flow_src.size() > 1);
      end
    end
  end
end

// =============================================================================
// Calibration watch
// =============================================================================

// While on, every good sample is compared with cal_ref of its job's mean, as
// the converter port showed it, and of the calibration entry last written
// over APB. Jobs are followed by counting ends of conversion, so the watch
// must be started while the block is idle and needs converters without
// faults and no reset while it is on.
logic [15:0] cal_seen_offset  [256];
logic [15:0] cal_seen_gain    [256];
bit          cal_watch_on;
longint      cal_watch_sum    [NumConv];
int          cal_watch_count  [NumConv];
int          cal_watch_src    [NumConv];
int          cal_watch_means  [192][$];
int          cal_watch_lowest [192];
int          cal_watch_highest[192];
int          cal_watch_good   [192];
longint      cal_watch_lock;
longint      cal_watch_safety;
longint      cal_watch_errors;
longint      cal_watch_clamped;

function automatic void cal_watch_start();
  for (int k = 0; k < NumConv; k++) begin
    cal_watch_sum[k]   = 0;
    cal_watch_count[k] = 0;
    cal_watch_src[k]   = -1;
  end
  for (int src = 0; src < 192; src++) begin
    cal_watch_means[src].delete();
    cal_watch_lowest[src]  = AdcMax + 1;
    cal_watch_highest[src] = -1;
    cal_watch_good[src]    = 0;
  end
  cal_watch_lock    = 0;
  cal_watch_safety  = 0;
  cal_watch_errors  = 0;
  cal_watch_clamped = 0;
  cal_watch_on      = 1'b1;
endfunction

function automatic void cal_watch_sample(int src, int data, string port);
  cal_ref_t want;
  int       mean;
  if (cal_watch_means[src].size() == 0) begin
    fail($sformatf("calibration watch: %s sample of source %0d with no job mean", port, src));
    return;
  end
  mean = cal_watch_means[src].pop_front();
  want = cal_ref(mean, cal_seen_offset[src], cal_seen_gain[src]);
  expect_true(data == want.sample,
              $sformatf("%s sample of source %0d: mean %0d offset %0d gain %04h gave %0d, second formula %0d",
                        port, src, mean, $signed(cal_seen_offset[src]), cal_seen_gain[src], data,
                        want.sample));
  if (want.clamped) cal_watch_clamped++;
  cal_watch_good[src]++;
endfunction

always @(posedge clk_i) begin
  if (rst_ni !== 1'b1) begin
    for (int src = 0; src < 256; src++) begin
      cal_seen_offset[src] = 16'h0000;
      cal_seen_gain[src]   = 16'h4000;
    end
    if (cal_watch_on) fail("calibration watch: reset while on");
  end else if (cycle >= first_cycle) begin
    // Calibration writes accepted at the port
    if (psel_i === 1'b1 && penable_i === 1'b1 && pwrite_i === 1'b1 && pready_o === 1'b1 &&
        pslverr_o === 1'b0 && paddr_i >= RegCalBase && paddr_i < RegCalBase + 12'h400) begin
      cal_seen_offset[int'(paddr_i - RegCalBase) >> 2] = pwdata_i[15:0];
      cal_seen_gain[int'(paddr_i - RegCalBase) >> 2]   = pwdata_i[31:16];
    end

    // Job means from the converter ports
    if (cal_watch_on) begin
      for (int k = 0; k < NumConv; k++) begin
        if (conv_eoc_i[k] === 1'b1) begin
          int src;
          int avg_count;
          src = mux_wire[k][int'(conv_sel_o[k])];
          if (src < 0 || (cal_watch_count[k] != 0 && src != cal_watch_src[k])) begin
            fail($sformatf("calibration watch: end of conversion on converter %0d input %0d outside a job",
                           k, conv_sel_o[k]));
          end else begin
            cal_watch_src[k] = src;
            cal_watch_sum[k] += longint'(conv_data_i[k]);
            cal_watch_count[k]++;
            avg_count = 1 << route_avg_tb[src];
            if (cal_watch_count[k] == avg_count) begin
              int mean;
              mean = int'((cal_watch_sum[k] + avg_count / 2) / avg_count);
              cal_watch_means[src].push_back(mean);
              if (mean < cal_watch_lowest[src]) cal_watch_lowest[src] = mean;
              if (mean > cal_watch_highest[src]) cal_watch_highest[src] = mean;
              cal_watch_sum[k]   = 0;
              cal_watch_count[k] = 0;
            end
          end
        end
      end

      // Samples on both client ports
      if (lock_rsp_valid_o === 1'b1) begin
        if (lock_rsp_error_o === 1'b1) cal_watch_errors++;
        else begin
          cal_watch_sample(int'(lock_rsp_tag_o) >> 2, int'(lock_rsp_data_o), "lock");
          cal_watch_lock++;
        end
      end
      if (safe_valid_o === 1'b1) begin
        if (safe_error_o === 1'b1) cal_watch_errors++;
        else begin
          cal_watch_sample((safe_kind_o ? 128 : 64) + int'(safe_laser_o), int'(safe_data_o), "safety");
          cal_watch_safety++;
        end
      end
    end
  end
end

// Called with the scan stopped and the lock client disabled. Every job mean
// must have been delivered, none with an error, and CLAMPS, cleared before
// the start, must count the clamped samples.
task automatic cal_watch_finish(string what);
  int     left;
  longint start;
  start = cycle;
  while (lock_pending() != 0) begin
    wait_cycles(16);
    if (cycle - start > drain_limit()) begin
      fail($sformatf("%s: %0d lock requests unanswered", what, lock_pending()));
      break;
    end
  end
  wait_idle(drain_limit());
  left = 0;
  for (int src = 0; src < 192; src++) left += cal_watch_means[src].size();
  for (int k = 0; k < NumConv; k++) left += cal_watch_count[k];
  cal_watch_on = 1'b0;
  expect_true(left == 0, $sformatf("%s: %0d conversions never reached a client port", what, left));
  expect_true(cal_watch_errors == 0, $sformatf("%s: %0d error results", what, cal_watch_errors));
  expect_true(cal_watch_lock + cal_watch_safety > 0, $sformatf("%s: no sample compared", what));
  expect_count(RegClamps, (cal_watch_clamped > 'hFFFF) ? 'hFFFF : int'(cal_watch_clamped),
               $sformatf("%s: CLAMPS counts the samples that the second formula clamps", what));
  $display("SUMMARY %s: %0d lock responses and %0d safety samples equal to the second formula of their job means, %0d clamped",
           what, cal_watch_lock, cal_watch_safety, cal_watch_clamped);
endtask

// =============================================================================
// Helpers
// =============================================================================

// One lock request of a channel and its response
task automatic ask(int chan, int limit, output bit error, output int data,
                   output longint latency);
  int     tag;
  int     seen;
  longint start;
  lock_issue(chan);
  tag   = lock_live_tag[chan];
  seen  = watch_tag_count[tag];
  start = cycle;
  while (watch_tag_count[tag] == seen) begin
    @(negedge clk_i);
    if (cycle - start > limit) begin
      fail($sformatf("lock request of channel %0d (tag %02h) unanswered after %0d cycles", chan,
                     tag, limit));
    end
  end
  error   = watch_tag_error[tag];
  data    = watch_tag_data[tag];
  latency = watch_tag_rsp[tag] - watch_tag_xfer[tag];
endtask

task automatic ask_good(int chan, int limit, string what);
  bit     error;
  int     data;
  longint latency;
  ask(chan, limit, error, data, latency);
  expect_true(!error, $sformatf("%s: channel %0d answered with the error flag", what, chan));
endtask

task automatic ask_error(int chan, int limit, string what);
  bit     error;
  int     data;
  longint latency;
  ask(chan, limit, error, data, latency);
  expect_true(error && data == 0, $sformatf("%s: channel %0d answered error %b data %0h, expected an error result",
                                            what, chan, error, data));
endtask

// Counters and events read after their causes have settled
task automatic expect_count(logic [ApbAddrW-1:0] addr, int want, string what);
  wait_cycles(4);
  read_expect(addr, DataW'(want), 32'hFFFF, what);
endtask

task automatic expect_event(int bit_index, bit want, string what);
  wait_cycles(4);
  read_expect(RegEvents, DataW'(want) << bit_index, DataW'(1) << bit_index, what);
endtask

task automatic clear_counts();
  write_ok(RegEvents, 32'h001F_FFFF);
  write_ok(RegTimeouts, 0);
  write_ok(RegSpurious, 0);
  write_ok(RegOverruns, 0);
  write_ok(RegParityErrs, 0);
  write_ok(RegLockErrors, 0);
  write_ok(RegScanErrors, 0);
  write_ok(RegClamps, 0);
endtask

task automatic expect_failed(int k, bit want, string what);
  wait_cycles(4);
  read_expect(RegStatus, DataW'(want) << (16 + k), DataW'(1) << (16 + k), what);
endtask

// The n-th present channel routed to converter k, or -1
function automatic int channel_on(int k, int n);
  for (int c = 0; c < NumChannels; c++) begin
    if (route_en_tb[c] && route_conv_tb[c] == k) begin
      if (n == 0) return c;
      n--;
    end
  end
  return -1;
endfunction

// Configuration writes need CTRL.RUN 0 and an idle block
task automatic pause_run();
  lock_hold = 1'b1;
  set_run(1'b0);
  while (lock_port_chan.size() != 0) wait_cycles(1);
  wait_idle(drain_limit());
endtask

task automatic resume_run();
  set_run(1'b1);
  lock_hold = 1'b0;
endtask

// Waits until the converter has no conversion and no quiet period left
task automatic wait_converter_free(int k);
  wait_cycles(window_max_tb[k] + 64);
endtask

// Cycle after the access phase of the last APB access, when the write took
// effect at the edge that ended that phase
function automatic longint access_cycle();
  return cycle - 1;
endfunction

// Calibration window reads back to back, one every third cycle
task automatic cal_reads(int count, inout int worst, inout int done);
  logic [DataW-1:0] data;
  bit               error;
  int               waits;
  for (int i = 0; i < count; i++) begin
    apb_access(1'b0, cal_addr($urandom_range(255)), '0, 4'h0, data, error, waits);
    expect_true(!error, "calibration read refused");
    if (waits > worst) worst = waits;
    done++;
  end
endtask

function automatic int job_time(int k, int settle, int avg_max);
  return settle + (1 << avg_max) * (conv_time_hi[k] + 2);
endfunction

function automatic int abs_int(int value);
  return (value < 0) ? -value : value;
endfunction

// =============================================================================
// Error cases: lock intake
// =============================================================================

// RUN 0, a channel not present, bad parity, a disabled route and a
// converter not present each refuse a request with an error response
task automatic test_lock_refusals();
  int refused;
  wait_init();
  setup_standard(0, 16);
  pause_run();
  lock_hold = 1'b0;

  ask_error(1, 200, "request decided with CTRL.RUN 0");
  refused = 1;

  write_ok(RegParityFlip, 32'h1);
  set_route(2, 1'b1, route_conv_tb[2], route_mux_tb[2], 0);
  write_ok(RegParityFlip, 32'h0);
  read_expect(route_addr(2), 32'h8000_0000, 32'h8000_0000, "route entry stored with bad parity");
  set_route(3, 1'b0, route_conv_tb[3], route_mux_tb[3], 0);
  if (NumConv < 8) set_route(4, 1'b1, NumConv, route_mux_tb[4], 0);
  set_run(1'b1);

  if (NumChannels < 64) begin
    ask_error(NumChannels + (63 - NumChannels) / 2, 200, "channel at or above NumChannels");
    refused++;
  end
  ask_error(2, 200, "route with bad parity");
  ask_error(3, 200, "route disabled");
  refused += 2;
  if (NumConv < 8) begin
    ask_error(4, 200, "route converter at or above NumConv");
    refused++;
  end
  ask_good(5, 2000, "usable route");

  expect_count(RegLockErrors, refused, "LOCK_ERRORS counts every refusal");
  expect_count(RegParityErrs, 1, "PARITY_ERRORS counts the bad route once");
  expect_event(EvLockError, 1'b1, "LOCK_ERROR event");
  expect_event(EvParity, 1'b1, "PARITY event");
  note($sformatf("lock refusals: %0d requests refused with error responses", refused));
endtask

// A new request of a queued channel replaces the queued job; a channel can
// also have one job converting and one queued
task automatic test_lock_replace();
  int     k;
  int     first;
  int     chan;
  int     old_tag;
  int     new_tag;
  int     third;
  int     old_seen;
  int     new_seen;
  int     third_seen;
  longint start;
  wait_init();
  setup_standard(0, 16);
  k     = $urandom_range(NumConv - 1);
  first = channel_on(k, 0);
  chan  = channel_on(k, 1);
  clear_counts();

  // The first channel holds the converter for 2,000 cycles
  pause_run();
  set_window(k, 24, 3000);
  resume_run();
  conv_time_lo[k] = 2000;
  conv_time_hi[k] = 2000;
  lock_issue(first);
  start = watch_starts[k];
  while (watch_starts[k] == start) @(negedge clk_i);
  conv_time_lo[k] = 30;
  conv_time_hi[k] = 40;

  // Queued, then asked again: the old tag ends at once with an error
  lock_issue(chan);
  old_tag  = lock_live_tag[chan];
  old_seen = watch_tag_count[old_tag];
  wait_cycles(20);
  lock_issue(chan);
  new_tag  = lock_live_tag[chan];
  new_seen = watch_tag_count[new_tag];
  start    = cycle;
  while (watch_tag_count[old_tag] == old_seen && cycle - start < 100) @(negedge clk_i);
  expect_true(watch_tag_count[old_tag] == old_seen + 1 && watch_tag_error[old_tag],
              $sformatf("replaced tag %02h: %0d responses, error %b", old_tag,
                        watch_tag_count[old_tag] - old_seen, watch_tag_error[old_tag]));
  expect_true(watch_tag_count[new_tag] == new_seen,
              "replacing request answered before the converter was free");

  // The replacing request converts once the converter is free
  start = cycle;
  while (watch_tag_count[new_tag] == new_seen && cycle - start < 3000) @(negedge clk_i);
  expect_true(watch_tag_count[new_tag] == new_seen + 1 && !watch_tag_error[new_tag],
              $sformatf("replacing tag %02h: %0d responses, error %b", new_tag,
                        watch_tag_count[new_tag] - new_seen, watch_tag_error[new_tag]));

  // One job converting and one queued: both answered
  conv_time_lo[k] = 150;
  conv_time_hi[k] = 150;
  lock_issue(chan);
  new_tag  = lock_live_tag[chan];
  new_seen = watch_tag_count[new_tag];
  start    = watch_starts[k];
  while (watch_starts[k] == start) @(negedge clk_i);
  wait_cycles(10);
  lock_issue(chan);
  third      = lock_live_tag[chan];
  third_seen = watch_tag_count[third];
  start      = cycle;
  while ((watch_tag_count[new_tag] == new_seen || watch_tag_count[third] == third_seen) &&
         cycle - start < 2000) begin
    @(negedge clk_i);
  end
  expect_true(watch_tag_count[new_tag] == new_seen + 1 && !watch_tag_error[new_tag] &&
              watch_tag_count[third] == third_seen + 1 && !watch_tag_error[third],
              "a converting job and a queued job of one channel did not both convert");
  conv_time_lo[k] = 30;
  conv_time_hi[k] = 40;
  expect_count(RegLockErrors, 1, "LOCK_ERRORS counts the replaced request");
endtask

// =============================================================================
// Error cases: scan entries
// =============================================================================

task automatic test_scan_errors();
  int  errors_seen;
  int  good_seen;
  wait_init();
  setup_standard(0, 16);
  pause_run();

  // Entry 1: POWER of laser 0 with bad parity, entry 2: CURRENT of laser 1
  // disabled, entry 3: POWER of laser 2 on a converter not present
  write_ok(RegParityFlip, 32'h1);
  set_route(64, 1'b1, route_conv_tb[64], route_mux_tb[64], 0);
  write_ok(RegParityFlip, 32'h0);
  set_route(129, 1'b0, route_conv_tb[129], route_mux_tb[129], 0);
  if (NumConv < 8) set_route(66, 1'b1, NumConv, route_mux_tb[66], 0);
  else set_route(66, 1'b0, route_conv_tb[66], route_mux_tb[66], 0);
  set_scan(0, NumLasers + (63 - NumLasers) / 2, 1'b0);
  set_scan(1, 0, 1'b0);
  set_scan(2, 1, 1'b1);
  set_scan(3, 2, 1'b0);
  set_scan(4, 3, 1'b0);
  write_ok(RegScanLength, 5);
  write_ok(RegScanPeriod, 3000);
  resume_run();

  safe_log.delete();
  set_scan_run(1'b1);
  while (safe_log.size() < 10) begin
    @(negedge clk_i);
    if (cycle > first_cycle + 12000) fail($sformatf("%0d safety samples of two passes", safe_log.size()));
  end
  set_scan_run(1'b0);
  wait_cycles(200);
  expect_true(safe_log.size() == 10, $sformatf("%0d safety samples, two passes of five entries",
                                               safe_log.size()));

  // Each pass: four error samples in list order, one good sample
  for (int pass = 0; pass < 2; pass++) begin
    int order[$];
    errors_seen = 0;
    good_seen   = 0;
    for (int i = 5 * pass; i < 5 * pass + 5 && i < safe_log.size(); i++) begin
      if (safe_log[i].error) begin
        errors_seen++;
        expect_true(safe_log[i].data == 0, "error sample with data");
        if (safe_log[i].laser == NumLasers + (63 - NumLasers) / 2) order.push_back(0);
        else if (safe_log[i].laser == 0 && !safe_log[i].kind) order.push_back(1);
        else if (safe_log[i].laser == 1 && safe_log[i].kind) order.push_back(2);
        else if (safe_log[i].laser == 2 && !safe_log[i].kind) order.push_back(3);
        else order.push_back(9);
      end else begin
        good_seen++;
        expect_true(safe_log[i].laser == 3 && !safe_log[i].kind,
                    $sformatf("good sample of laser %0d kind %0d", safe_log[i].laser, safe_log[i].kind));
      end
    end
    expect_true(errors_seen == 4 && good_seen == 1,
                $sformatf("pass %0d: %0d error and %0d good samples, expected 4 and 1", pass,
                          errors_seen, good_seen));
    expect_true(order.size() == 4 && order[0] == 0 && order[1] == 1 && order[2] == 2 && order[3] == 3,
                $sformatf("pass %0d: error samples out of list order %p", pass, order));
  end
  expect_count(RegScanErrors, 8, "SCAN_ERRORS counts every error sample");
  expect_count(RegParityErrs, 2, "PARITY_ERRORS counts the bad route once a pass");
  expect_event(EvScanError, 1'b1, "SCAN_ERROR event");
  expect_event(EvParity, 1'b1, "PARITY event");
endtask

// =============================================================================
// Error cases: conversions
// =============================================================================

// A stopped conversion with one end pulse placed by the test, so that the
// converter gives exactly that end
task automatic start_with_end(int k, int chan, int offset, output longint started,
                             output longint ended);
  longint prior;
  conv_fault[k]       = FaultStop;
  conv_fault_count[k] = 1;
  prior = watch_starts[k];
  lock_issue(chan);
  while (watch_starts[k] == prior) @(negedge clk_i);
  started = watch_start[k];
  while (cycle < started + offset - 1) @(negedge clk_i);
  conv_spurious(k);
  @(negedge clk_i);
  @(negedge clk_i);
  ended = watch_eoc[k];
endtask

// One end pulse on converter k in the next cycle, and the cycle it was seen in
task automatic spurious_now(int k, output longint at);
  longint seen;
  seen = watch_eoc[k];
  conv_spurious(k);
  while (watch_eoc[k] == seen) begin
    @(negedge clk_i);
    if (cycle - seen > 1000000) break;
  end
  at = watch_eoc[k];
endtask

task automatic first_start_after(int k, longint after, int limit, output longint start);
  longint begin_cycle;
  begin_cycle = cycle;
  while (watch_start[k] <= after) begin
    @(negedge clk_i);
    if (cycle - begin_cycle > limit) fail($sformatf("converter %0d made no start after cycle %0d", k, after));
  end
  start = watch_start[k];
endtask

// An early end ends the job with an error, counts SPURIOUS and starts a
// quiet period of w_max cycles
task automatic test_early_end();
  int     k;
  int     chan;
  int     tag;
  longint started;
  longint ended;
  longint next;
  wait_init();
  setup_standard(0, 16);
  pause_run();
  write_ok(RegFailLimit, 8);
  resume_run();
  clear_counts();
  k    = $urandom_range(NumConv - 1);
  chan = channel_on(k, 0);
  wait_converter_free(k);
  ask_good(chan, 6000, "good conversion, which clears the failure count");

  for (int offset = 3; offset < 24; offset += 11) begin
    start_with_end(k, chan, offset, started, ended);
    tag = lock_live_tag[chan];
    expect_true(ended == started + offset, $sformatf("end placed in cycle %0d, seen %0d",
                                                     started + offset, ended));
    wait_cycles(NumConv + 14);
    expect_true(watch_tag_rsp[tag] > started && watch_tag_error[tag],
                $sformatf("early end at d = %0d: the job did not end with an error", offset));
    ask_good(chan, 2000, "request after the early end");
    next = watch_start[k];
    expect_true(next >= ended + window_max_tb[k] + 1,
                $sformatf("start in cycle %0d inside the quiet period after the early end in %0d",
                          next, ended));
  end
  expect_count(RegSpurious, 2, "SPURIOUS_ENDS counts each early end");
  expect_count(RegTimeouts, 0, "no timeout");
  expect_event(EvSpurious, 1'b1, "SPURIOUS event");
  expect_count(RegLockErrors, 2, "LOCK_ERRORS counts each failed job");

  // Early ends count toward FAIL_LIMIT
  pause_run();
  write_ok(RegFailLimit, 2);
  resume_run();
  wait_converter_free(k);
  start_with_end(k, chan, 5, started, ended);
  wait_cycles(NumConv + 14);
  expect_failed(k, 1'b0, "one early end of FAIL_LIMIT 2");
  start_with_end(k, chan, 9, started, ended);
  expect_failed(k, 1'b1, "two early ends in a row reach FAIL_LIMIT 2");
  expect_event(EvFailed + k, 1'b1, "FAILED event");
  restart(k);
endtask

// No end by w_max: abort in s + w_max + 1, error result, TIMEOUT, quiet period
task automatic test_timeout_abort();
  int     chan;
  int     tag;
  longint started;
  longint abort_cycle;
  longint next;
  int     wmax;
  wait_init();
  setup_standard(0, 16);
  pause_run();
  write_ok(RegFailLimit, 8);
  resume_run();
  clear_counts();
  for (int k = 0; k < NumConv; k++) begin
    chan = channel_on(k, 0);
    wmax = window_max_tb[k];
    conv_fault[k]       = FaultStop;
    conv_fault_count[k] = 1;
    ask_error(chan, 2 * wmax + 200, "conversion with no end");
    tag         = lock_live_tag[chan];
    started     = watch_start[k];
    abort_cycle = watch_abort[k];
    expect_true(abort_cycle == started + wmax + 1,
                $sformatf("converter %0d: abort in cycle %0d, start %0d, w_max %0d", k, abort_cycle,
                          started, wmax));
    expect_true(watch_tag_rsp[tag] > abort_cycle, "error result before the abort");
    ask_good(chan, 2 * wmax + 200, "request after the timeout");
    next = watch_start[k];
    expect_true(next >= abort_cycle + wmax + 1,
                $sformatf("converter %0d: start in cycle %0d inside the quiet period after the abort in %0d",
                          k, next, abort_cycle));
    expect_event(EvTimeout + k, 1'b1, $sformatf("TIMEOUT event of converter %0d", k));
  end
  expect_count(RegTimeouts, NumConv, "TIMEOUTS counts each abort");
  expect_count(RegSpurious, 0, "no spurious end");
endtask

// An end in a quiet period counts SPURIOUS, restarts the period and counts
// as a failed conversion
task automatic test_quiet_end();
  int     k;
  int     chan;
  longint abort_cycle;
  longint spurious_cycle;
  longint next;
  wait_init();
  setup_standard(0, 16);
  pause_run();
  write_ok(RegFailLimit, 3);
  resume_run();
  clear_counts();
  k    = $urandom_range(NumConv - 1);
  chan = channel_on(k, 0);
  wait_converter_free(k);
  ask_good(chan, 6000, "good conversion, which clears the failure count");

  // Timeout, then an end in its quiet period: two failures of three
  conv_fault[k]       = FaultStop;
  conv_fault_count[k] = 1;
  ask_error(chan, 1000, "timeout");
  abort_cycle = watch_abort[k];
  while (cycle < abort_cycle + 100) @(negedge clk_i);
  spurious_now(k, spurious_cycle);
  expect_true(spurious_cycle > abort_cycle, "the end in the quiet period was not seen");
  ask_good(chan, 2000, "request after the quiet period");
  next = watch_start[k];
  expect_true(next >= spurious_cycle + window_max_tb[k] + 1,
              $sformatf("start in cycle %0d, quiet period restarted by the end in %0d", next,
                        spurious_cycle));
  expect_count(RegSpurious, 1, "SPURIOUS_ENDS counts the end in the quiet period");
  expect_failed(k, 1'b0, "two failures of FAIL_LIMIT 3");

  // Timeout and two ends in its quiet period: three failures, FAILED
  conv_fault[k]       = FaultStop;
  conv_fault_count[k] = 1;
  ask_error(chan, 1000, "timeout");
  abort_cycle = watch_abort[k];
  while (cycle < abort_cycle + 50) @(negedge clk_i);
  conv_spurious(k);
  wait_cycles(60);
  conv_spurious(k);
  expect_failed(k, 1'b1, "timeout and two ends in quiet periods reach FAIL_LIMIT 3");
  expect_event(EvFailed + k, 1'b1, "FAILED event");
  expect_count(RegSpurious, 3, "SPURIOUS_ENDS counts every end in a quiet period");
  restart(k);
  wait_converter_free(k);
  ask_good(chan, 2000, "request after CONV_RESTART");
endtask

// An end with no conversion in progress outside a quiet period counts
// SPURIOUS only: no failure, no quiet period, in idle and in settling
task automatic test_idle_end();
  int     k;
  int     chan;
  int     other;
  longint spurious_cycle;
  longint prior;
  wait_init();
  setup_standard(0, 16);
  pause_run();
  write_ok(RegFailLimit, 1);
  write_ok(RegSettle, 120);
  resume_run();
  clear_counts();
  k     = $urandom_range(NumConv - 1);
  chan  = channel_on(k, 0);
  other = channel_on(k, 1);

  // Out of the reset quiet period of CONV_MAX 4,000
  while (cycle < first_cycle + 4100) wait_cycles(16);
  ask_good(chan, 2000, "first request");

  // Idle
  wait_cycles(50);
  spurious_now(k, spurious_cycle);
  ask_good(chan, 2000, "request after an idle end");
  expect_true(watch_start[k] < spurious_cycle + window_max_tb[k],
              $sformatf("start in cycle %0d waited for a quiet period after the idle end in %0d",
                        watch_start[k], spurious_cycle));
  expect_failed(k, 1'b0, "an idle end is no failure with FAIL_LIMIT 1");

  // Settling: a request of another input, and an end before its start
  prior = cycle;
  lock_issue(other);
  while (int'(conv_sel_o[k]) != route_mux_tb[other] && cycle - prior < 500) @(negedge clk_i);
  wait_cycles(30);
  conv_spurious(k);
  wait_cycles(400);
  expect_true(watch_good[other] == 1, "request whose settling saw an end did not convert");
  expect_failed(k, 1'b0, "an end during settling is no failure with FAIL_LIMIT 1");
  expect_count(RegSpurious, 2, "SPURIOUS_ENDS counts the idle and settling ends");
  expect_count(RegLockErrors, 0, "no error result");
endtask

// FAIL_LIMIT consecutive failures make the converter FAILED, a good
// conversion clears the count, jobs at a FAILED converter end at once,
// CONV_RESTART returns it through a quiet period
task automatic test_fail_limit();
  int     k;
  int     chan;
  int     other_k;
  longint starts;
  longint restart_cycle;
  longint latency;
  int     data;
  bit     error;
  int     entries;
  wait_init();
  setup_standard(0, 16);
  k       = $urandom_range(NumConv - 1);
  other_k = (k + 1) % NumConv;
  chan    = channel_on(k, 0);
  pause_run();
  write_ok(RegFailLimit, 3);
  entries = 0;
  for (int laser = 0; laser < NumLasers; laser++) begin
    if (route_conv_tb[64 + laser] == k && entries < 4) begin
      set_scan(entries, laser, 1'b0);
      entries++;
    end
  end
  write_ok(RegScanLength, entries);
  write_ok(RegScanPeriod, 24'hFF_FFFF);
  resume_run();
  clear_counts();
  wait_converter_free(k);
  ask_good(chan, 6000, "good conversion, which clears the failure count");

  // Two failures, then a good conversion clears the count
  conv_fault[k]       = FaultStop;
  conv_fault_count[k] = 2;
  ask_error(chan, 1000, "first timeout");
  ask_error(chan, 1000, "second timeout");
  expect_failed(k, 1'b0, "two failures of FAIL_LIMIT 3");
  ask_good(chan, 1000, "good conversion");
  conv_fault[k]       = FaultStop;
  conv_fault_count[k] = 2;
  ask_error(chan, 1000, "timeout after the good conversion");
  ask_error(chan, 1000, "timeout after the good conversion");
  expect_failed(k, 1'b0, "the good conversion cleared the failure count");
  expect_event(EvFailed + k, 1'b0, "no FAILED event");

  // Third consecutive failure
  conv_fault[k]       = FaultStop;
  conv_fault_count[k] = 1;
  ask_error(chan, 1000, "third timeout");
  expect_failed(k, 1'b1, "FAIL_LIMIT reached");
  expect_event(EvFailed + k, 1'b1, "FAILED event");

  // Jobs at the FAILED converter end at once, with no start
  starts = watch_starts[k];
  for (int i = 0; i < 4; i++) begin
    ask(chan, 200, error, data, latency);
    expect_true(error, "job at a FAILED converter answered without the error flag");
    expect_true(latency <= NumConv + 14,
                $sformatf("job at a FAILED converter answered %0d cycles after its transfer", latency));
  end
  safe_log.delete();
  set_scan_run(1'b1);
  wait_cycles(400);
  set_scan_run(1'b0);
  expect_true(safe_log.size() == entries, $sformatf("%0d safety samples of %0d entries at the FAILED converter",
                                                    safe_log.size(), entries));
  foreach (safe_log[i]) expect_true(safe_log[i].error, "safety job at a FAILED converter without the error flag");
  expect_true(watch_starts[k] == starts, "a FAILED converter started a conversion");

  // An end at the FAILED converter counts SPURIOUS
  write_ok(RegSpurious, 0);
  conv_spurious(k);
  expect_count(RegSpurious, 1, "end at a FAILED converter");

  // CONV_RESTART of a converter not FAILED has no effect: no quiet period
  restart(other_k);
  wait_cycles(8);
  read_expect(RegStatus, 32'h0, DataW'(1) << (16 + other_k), "CONV_RESTART of a working converter");
  ask(channel_on(other_k, 0), 2000, error, data, latency);
  expect_true(!error && latency < window_max_tb[other_k],
              $sformatf("request after CONV_RESTART of a working converter: error %b, %0d cycles", error,
                        latency));

  // CONV_RESTART returns through a quiet period
  restart(k);
  restart_cycle = access_cycle();
  expect_failed(k, 1'b0, "CONV_RESTART clears FAILED");
  ask_good(chan, 2000, "request after CONV_RESTART");
  expect_true(watch_start[k] >= restart_cycle + window_max_tb[k] - 1,
              $sformatf("first start in cycle %0d, CONV_RESTART in %0d with w_max %0d", watch_start[k],
                        restart_cycle, window_max_tb[k]));
endtask

// =============================================================================
// FAILED converter: safety jobs first
// =============================================================================

// Index in safe_log of the first POWER sample of a laser after a cycle, or -1
function automatic int sample_after(int laser, longint after);
  foreach (safe_log[i]) begin
    if (safe_log[i].laser == laser && !safe_log[i].kind && safe_log[i].cycle > after) return i;
  end
  return -1;
endfunction

function automatic bit good_lock_after(const ref int chans[$], input longint after);
  foreach (log_lock[i]) begin
    if (log_lock[i].chan inside {chans} && log_lock[i].rsp > after && !log_lock[i].error) return 1'b1;
  end
  return 1'b0;
endfunction

task automatic wait_channels_quiet(const ref int chans[$], input int limit);
  longint start;
  bit     live;
  start = cycle;
  do begin
    live = 1'b0;
    foreach (chans[i]) if (lock_live[chans[i]]) live = 1'b1;
    if (live) wait_cycles(8);
    if (cycle - start > limit) fail($sformatf("channels %p still owed a response after %0d cycles", chans, limit));
  end while (live);
endtask

task automatic wait_safety_done(int limit);
  longint start;
  start = cycle;
  while (u_sb.safety_open() != 0) begin
    wait_cycles(8);
    if (cycle - start > limit) fail($sformatf("%0d scan entries still owed a sample after %0d cycles",
                                              u_sb.safety_open(), limit));
  end
endtask

// One round at converter k, which fails on lock jobs alone because fewer
// than LOCK_SHARE of them go after its last safety job. A converting
// controller takes no job, so a lock job transferred two cycles before the
// abort into FAILED is still queued then, and the pass's entry is in the
// slot once the scan bound has passed since the pass start.
task automatic failed_round(int k, int laser, int fail_limit, int share, int settle, int hold, inout int pairs,
                           inout int worst_wait, output int waiting, output longint safety_latency);
  int     chans[$];
  int     safety_input;
  int     wmax;
  int     bound;
  int     stuck_chan;
  int     stuck_sel;
  int     safety_index;
  int     failed_lock;
  int     failed_safety;
  int     good_lock;
  int     good_safety;
  bit     short_checked;
  bit     safety_taken;
  longint start;
  longint pass_start;
  longint failed_at;
  longint restart_at;
  longint stuck_start;
  longint stuck_out;
  longint safety_out;
  longint first_after;
  wmax         = window_max_tb[k];
  safety_input = route_mux_tb[64 + laser];
  for (int c = 0; c < NumChannels; c++) if (route_en_tb[c] && route_conv_tb[c] == k) chans.push_back(c);

  // Traffic on the other converters only
  for (int c = 0; c < NumChannels; c++) lock_enable[c] = route_en_tb[c] && route_conv_tb[c] != k;
  wait_channels_quiet(chans, 20_000);

  // A safety job last, so that no lock job counts toward the share
  safe_log.delete();
  set_scan_run(1'b1);
  start = access_cycle();
  while (sample_after(laser, start) < 0) begin
    wait_cycles(4);
    if (cycle - start > 6000) fail($sformatf("converter %0d: no sample of laser %0d after the scan started", k, laser));
  end
  expect_true(!safe_log[sample_after(laser, start)].error,
              $sformatf("converter %0d: sample of laser %0d with the error flag before the faults", k, laser));
  set_scan_run(1'b0);
  wait_safety_done(20_000);

  // Every conversion stuck, lock jobs first, then a pass
  log_clear();
  safe_log.delete();
  log_on              = 1'b1;
  conv_fault[k]       = FaultStop;
  conv_fault_count[k] = -1;
  start               = watch_starts[k];
  foreach (chans[i]) lock_enable[chans[i]] = 1'b1;
  while (watch_starts[k] == start) @(negedge clk_i);
  set_scan_run(1'b1);
  pass_start = access_cycle() + 1;

  // FAILED at the FAIL_LIMIT-th abort in a row
  start         = cycle;
  short_checked = 1'b0;
  while (log_abort[k].size() < fail_limit) begin
    @(negedge clk_i);
    if (log_abort[k].size() == fail_limit - 1 && !short_checked) begin
      short_checked = 1'b1;
      expect_failed(k, 1'b0, "one abort short of FAIL_LIMIT");
    end
    if (cycle - start > fail_limit * (2 * wmax + 200)) fail($sformatf("converter %0d: %0d aborts of %0d", k,
                                                                       log_abort[k].size(), fail_limit));
  end
  failed_at = log_abort[k][fail_limit - 1];
  expect_failed(k, 1'b1, "FAIL_LIMIT aborts in a row");
  expect_event(EvFailed + k, 1'b1, "FAILED event");
  wait_cycles(hold);
  expect_failed(k, 1'b1, "FAILED while jobs keep arriving");

  // CONV_RESTART, then good results of both kinds
  conv_fault[k]       = FaultNone;
  conv_fault_count[k] = 0;
  restart(k);
  restart_at = access_cycle();
  expect_failed(k, 1'b0, "CONV_RESTART clears FAILED");
  start = cycle;
  while (!good_lock_after(chans, restart_at + NumConv + 14) ||
         sample_after(laser, restart_at + NumConv + 14) < 0) begin
    wait_cycles(8);
    if (cycle - start > wmax + 6000) begin
      fail($sformatf("converter %0d: no good result of both kinds after CONV_RESTART", k));
    end
  end
  foreach (chans[i]) lock_enable[chans[i]] = 1'b0;
  set_scan_run(1'b0);
  wait_channels_quiet(chans, 20_000);
  wait_safety_done(20_000);
  log_on = 1'b0;

  // Job taken by each start up to the abort that made it FAILED
  safety_taken = 1'b0;
  stuck_start  = -1;
  stuck_sel    = -1;
  foreach (log_start[k][i]) begin
    if (log_start[k][i] > failed_at) break;
    if (log_sel[k][i] == safety_input) safety_taken = 1'b1;
    stuck_start = log_start[k][i];
    stuck_sel   = log_sel[k][i];
  end
  stuck_chan = (stuck_sel >= 0) ? mux_wire[k][stuck_sel] : -1;
  expect_true(!safety_taken && sample_after(laser, -1) >= 0 && safe_log[sample_after(laser, -1)].cycle > failed_at,
              $sformatf("converter %0d: the entry of laser %0d was taken before FAILED", k, laser));
  expect_true(stuck_chan >= 0 && stuck_chan < 64 && stuck_start == failed_at - wmax - 1,
              $sformatf("converter %0d: the conversion aborted in cycle %0d was not a lock job's", k, failed_at));
  bound = (share + 2) * (settle + wmax + 2);
  expect_true(failed_at >= pass_start + bound,
              $sformatf("converter %0d: FAILED in cycle %0d, before the scan bound %0d from the pass start %0d",
                        k, failed_at, bound, pass_start));

  // Every lock job waiting beside the safety job leaves after it
  safety_index = sample_after(laser, failed_at);
  safety_out   = safe_log[safety_index].cycle;
  stuck_out    = -1;
  waiting      = 0;
  foreach (log_lock[i]) begin
    if (!(log_lock[i].chan inside {chans})) continue;
    if (log_lock[i].chan == stuck_chan && log_lock[i].xfer < stuck_start && log_lock[i].rsp > failed_at) begin
      stuck_out = log_lock[i].rsp;
      continue;
    end
    if (log_lock[i].xfer + 2 > failed_at || (log_lock[i].rsp >= 0 && log_lock[i].rsp <= failed_at)) continue;
    waiting++;
    pairs++;
    expect_true(log_lock[i].rsp > failed_at && log_lock[i].error && log_lock[i].data == 0,
                $sformatf("converter %0d: lock job tag %02h queued at FAILED answered in %0d, error %b data %0h",
                          k, log_lock[i].tag, log_lock[i].rsp, log_lock[i].error, log_lock[i].data));
    expect_true(safety_out < log_lock[i].rsp,
                $sformatf("converter %0d: lock job tag %02h left in cycle %0d, the safety job that waited with it at FAILED in %0d",
                          k, log_lock[i].tag, log_lock[i].rsp, safety_out));
  end
  expect_true(waiting > share - fail_limit,
              $sformatf("converter %0d: %0d lock jobs queued at FAILED, the share would leave %0d before the safety job",
                        k, waiting, share - fail_limit));
  expect_true(safe_log[safety_index].error && safe_log[safety_index].data == 0,
              $sformatf("converter %0d: safety job at FAILED sampled with error %b data %0h", k,
                        safe_log[safety_index].error, safe_log[safety_index].data));
  expect_true(stuck_out > failed_at && stuck_out <= failed_at + NumConv + 11,
              $sformatf("converter %0d: aborted job answered in cycle %0d, abort in %0d", k, stuck_out, failed_at));
  expect_true(safety_out <= stuck_out + NumConv + 11,
              $sformatf("converter %0d: safety job left in cycle %0d, its register was free by %0d", k, safety_out,
                        stuck_out));
  safety_latency = safety_out - failed_at;
  if (waiting > worst_wait) worst_wait = waiting;

  // No start while FAILED, errors only, good results once back
  first_after = -1;
  foreach (log_start[k][i]) begin
    if (log_start[k][i] > failed_at) begin
      first_after = log_start[k][i];
      break;
    end
  end
  expect_true(first_after >= restart_at + wmax - 1,
              $sformatf("converter %0d: start in cycle %0d, FAILED in %0d, CONV_RESTART in %0d", k, first_after,
                        failed_at, restart_at));
  failed_lock   = 0;
  failed_safety = 0;
  good_lock     = 0;
  good_safety   = 0;
  foreach (log_lock[i]) begin
    if (!(log_lock[i].chan inside {chans}) || log_lock[i].rsp <= failed_at) continue;
    if (log_lock[i].rsp <= restart_at) begin
      expect_true(log_lock[i].error, $sformatf("converter %0d: good lock response in cycle %0d while FAILED", k,
                                               log_lock[i].rsp));
      failed_lock++;
    end else if (log_lock[i].rsp > restart_at + NumConv + 14) begin
      expect_true(!log_lock[i].error, $sformatf("converter %0d: lock error in cycle %0d after CONV_RESTART", k,
                                                log_lock[i].rsp));
      good_lock++;
    end
  end
  foreach (safe_log[i]) begin
    if (safe_log[i].laser != laser || safe_log[i].kind || safe_log[i].cycle <= failed_at) continue;
    if (safe_log[i].cycle <= restart_at) begin
      expect_true(safe_log[i].error, $sformatf("converter %0d: good safety sample in cycle %0d while FAILED", k,
                                               safe_log[i].cycle));
      failed_safety++;
    end else if (safe_log[i].cycle > restart_at + NumConv + 14) begin
      expect_true(!safe_log[i].error, $sformatf("converter %0d: safety error in cycle %0d after CONV_RESTART", k,
                                                safe_log[i].cycle));
      good_safety++;
    end
  end
  expect_true(failed_lock > waiting && failed_safety > 1,
              $sformatf("converter %0d: %0d lock and %0d safety errors while FAILED", k, failed_lock, failed_safety));
  expect_true(good_lock > 0 && good_safety > 0,
              $sformatf("converter %0d: %0d good lock and %0d good safety results after CONV_RESTART", k, good_lock,
                        good_safety));
  $display("SUMMARY failed_safety_first: converter %0d FAILED in cycle %0d, %0d cycles after the pass start (scan bound %0d), with %0d lock jobs queued and laser %0d in its slot; safety error out %0d cycles after the abort; while FAILED %0d lock and %0d safety errors, no start; after CONV_RESTART %0d good lock and %0d good safety results",
           k, failed_at, failed_at - pass_start, bound, waiting, laser, safety_out - failed_at, failed_lock,
           failed_safety, good_lock, good_safety);
endtask

// With FAIL_LIMIT 7 and LOCK_SHARE 8 a working converter would take one more
// lock job before the safety job, and a FAILED one must not
task automatic test_failed_safety_first();
  int     fail_limit;
  int     share;
  int     settle;
  int     laser_of [NumConv];
  int     convs[$];
  int     entries;
  int     pairs;
  int     worst_wait;
  int     waiting;
  int     first;
  longint latency;
  longint worst_latency;
  fail_limit = 7;
  share      = 8;
  settle     = 16;
  wait_init();
  setup_standard(0, settle);
  pause_run();
  write_ok(RegFailLimit, fail_limit);
  write_ok(RegLockShare, share);
  entries = 0;
  for (int k = 0; k < NumConv; k++) begin
    laser_of[k] = -1;
    for (int laser = 0; laser < NumLasers; laser++) begin
      if (laser_of[k] < 0 && route_conv_tb[64 + laser] == k) laser_of[k] = laser;
    end
    if (laser_of[k] >= 0) begin
      set_scan(entries, laser_of[k], 1'b0);
      convs.push_back(k);
      entries++;
    end
  end
  write_ok(RegScanLength, entries);
  write_ok(RegScanPeriod, 400);
  resume_run();
  lock_gap_lo  = 4;
  lock_gap_hi  = 40;
  lock_timeout = 1_000_000;

  // Out of the reset quiet period of CONV_MAX 4,000
  while (cycle < first_cycle + 4100) wait_cycles(16);

  pairs         = 0;
  worst_wait    = 0;
  worst_latency = 0;
  first         = $urandom_range(convs.size() - 1);
  for (int round = 0; round < 3; round++) begin
    int k;
    k = convs[(first + round) % convs.size()];
    failed_round(k, laser_of[k], fail_limit, share, settle, 2000, pairs, worst_wait, waiting, latency);
    if (latency > worst_latency) worst_latency = latency;
  end
  expect_true(pairs > 0, "no lock job waited beside a safety job at a FAILED converter");
  $display("SUMMARY failed_safety_first: %0d pairs of a safety job and a lock job waiting together at FAILED checked in 3 rounds, safety first in every one; up to %0d lock jobs queued with FAIL_LIMIT %0d and LOCK_SHARE %0d; safety error out within %0d cycles of the abort",
           pairs, worst_wait, fail_limit, share, worst_latency);
endtask

// =============================================================================
// Error cases: calibration parity, overrun, clamp
// =============================================================================

task automatic test_cal_parity();
  int k;
  int chan;
  int laser;
  int good_chan;
  wait_init();
  setup_standard(0, 16);
  chan      = 7;
  good_chan = 8;
  laser     = 2;
  pause_run();
  write_ok(RegParityFlip, 32'h2);
  set_cal(chan, 3, 'h4001);
  set_cal(64 + laser, -2, 'h3FFF);
  write_ok(RegParityFlip, 32'h0);
  read_expect(cal_addr(chan), 32'h4001_0003, '1, "calibration read shows the stored entry");
  set_scan(0, laser, 1'b0);
  set_scan(1, laser + 1, 1'b0);
  write_ok(RegScanLength, 2);
  write_ok(RegScanPeriod, 24'hFF_FFFF);
  resume_run();
  clear_counts();

  k = route_conv_tb[chan];
  for (int i = 0; i < 2; i++) begin
    longint starts;
    starts = watch_starts[k];
    ask_error(chan, 2000, "calibration entry with bad parity");
    expect_true(watch_starts[k] > starts, "the job with bad calibration parity was not converted");
  end
  ask_good(good_chan, 2000, "channel with good calibration");
  expect_count(RegParityErrs, 2, "PARITY_ERRORS counts each job");

  safe_log.delete();
  set_scan_run(1'b1);
  while (safe_log.size() < 2 && cycle < first_cycle + 20000) @(negedge clk_i);
  set_scan_run(1'b0);
  foreach (safe_log[i]) begin
    expect_true(safe_log[i].error == (safe_log[i].laser == laser),
                $sformatf("safety sample of laser %0d error %b", safe_log[i].laser, safe_log[i].error));
  end
  expect_count(RegParityErrs, 3, "PARITY_ERRORS counts the safety job");
  expect_event(EvParity, 1'b1, "PARITY event");
  expect_count(RegLockErrors, 2, "LOCK_ERRORS");
  expect_count(RegScanErrors, 1, "SCAN_ERRORS");

  // Written again with good parity
  pause_run();
  set_cal(chan, 3, 'h4001);
  resume_run();
  ask_good(chan, 2000, "calibration entry written again");
endtask

// A pass longer than its period: OVERRUN once a pass, the next pass in the
// cycle after the late one ends
task automatic test_overrun();
  int     k;
  int     entries;
  int     period;
  longint pass_first [$];
  longint pass_last  [$];
  int     worst_gap;
  int     gap_bound;
  wait_init();
  setup_standard(0, 16);
  k       = $urandom_range(NumConv - 1);
  entries = 8;
  period  = 200;
  pause_run();
  for (int laser = 0; laser < entries; laser++) begin
    set_route(64 + laser, 1'b1, k, NumInputs / 2 + laser, 0);
    set_scan(laser, laser, 1'b0);
  end
  write_ok(RegScanLength, entries);
  write_ok(RegScanPeriod, period);
  resume_run();
  clear_counts();
  log_clear();
  log_on = 1'b1;
  safe_log.delete();
  set_scan_run(1'b1);
  while (safe_log.size() < 5 * entries) begin
    @(negedge clk_i);
    if (cycle > first_cycle + 20000) fail("five passes did not end");
  end
  set_scan_run(1'b0);
  log_on = 1'b0;

  // List order, passes not interleaved
  for (int i = 0; i < 5 * entries; i++) begin
    expect_true(safe_log[i].laser == i % entries && !safe_log[i].error,
                $sformatf("sample %0d of laser %0d error %b, expected laser %0d", i, safe_log[i].laser,
                          safe_log[i].error, i % entries));
  end

  // Starts of each pass's first and last entry
  for (int i = 0; i < log_start[k].size(); i++) begin
    int laser;
    laser = log_sel[k][i] - NumInputs / 2;
    if (laser == 0) pass_first.push_back(log_start[k][i]);
    if (laser == entries - 1) pass_last.push_back(log_start[k][i]);
  end
  worst_gap = 0;
  for (int p = 0; p + 1 < pass_first.size() && p < pass_last.size(); p++) begin
    int gap;
    gap = int'(pass_first[p + 1] - pass_last[p]);
    if (gap > worst_gap) worst_gap = gap;
  end
  gap_bound = conv_time_hi[k] + 16 + 8;
  expect_true(pass_first.size() >= 5, $sformatf("%0d pass starts seen", pass_first.size()));
  expect_true(worst_gap <= gap_bound,
              $sformatf("a late pass's next pass started its first entry %0d cycles after the last entry, bound %0d",
                        worst_gap, gap_bound));
  expect_count(RegOverruns, 5, "OVERRUNS counts each late pass once");
  expect_event(EvOverrun, 1'b1, "OVERRUN event");
  note($sformatf("overrun: 5 late passes of %0d entries with a period of %0d, next pass first start at most %0d cycles after the late pass's last",
                 entries, period, worst_gap));
endtask

task automatic test_clamp();
  int     high_chan;
  int     low_chan;
  bit     error;
  int     data;
  longint latency;
  wait_init();
  setup_standard(0, 16);
  high_chan = 10;
  low_chan  = 11;
  source_set(high_chan, 0.5 * real'(AdcMax));
  source_set(low_chan, 0.5 * real'(AdcMax));
  pause_run();
  set_cal(high_chan, -(AdcMax + 1), 'h4000);
  set_cal(low_chan, AdcMax, 'h4000);
  resume_run();
  clear_counts();
  ask(high_chan, 2000, error, data, latency);
  expect_true(!error && data == AdcMax, $sformatf("clamped high: error %b data %0h", error, data));
  ask(low_chan, 2000, error, data, latency);
  expect_true(!error && data == 0, $sformatf("clamped low: error %b data %0h", error, data));
  expect_count(RegClamps, 2, "CLAMPS counts both");
  expect_count(RegLockErrors, 0, "a clamped sample is good");
endtask

// =============================================================================
// Access rules
// =============================================================================

task automatic read_refused(logic [ApbAddrW-1:0] addr, string what);
  logic [DataW-1:0] data;
  bit               error;
  int               waits;
  apb_access(1'b0, addr, '0, 4'h0, data, error, waits);
  expect_true(error && data == '0,
              $sformatf("%s: read of %03h error %b data %08h", what, addr, error, data));
endtask

task automatic write_strobe(logic [ApbAddrW-1:0] addr, logic [DataW-1:0] data, logic [3:0] strb,
                            bit refused, string what);
  logic [DataW-1:0] rdata;
  bit               error;
  int               waits;
  apb_access(1'b1, addr, data, strb, rdata, error, waits);
  expect_true(error == refused, $sformatf("%s: write of %03h with strobes %h %s", what, addr, strb,
                                          error ? "refused" : "accepted"));
endtask

task automatic test_apb_refusals();
  logic [DataW-1:0] data;
  int               k;
  int               chan;
  longint           starts;

  // Rule 7, while INIT is 1
  read_expect(RegStatus, 32'h2, 32'h2, "INIT high after reset");
  read_refused(cal_addr(5), "calibration read during INIT");
  write_expect(cal_addr(5), 32'h4000_0001, 1'b1, "calibration write during INIT");
  write_expect(RegCtrl, 32'h1, 1'b1, "CTRL.RUN set during INIT");
  write_expect(RegCtrl, 32'h0, 1'b0, "CTRL.RUN cleared during INIT");
  read_expect(RegCtrl, 32'h0, '1, "CTRL unchanged");
  read_expect(RegStatus, 32'h2, 32'h2, "INIT still high");
  wait_init();
  read_expect(cal_addr(5), 32'h4000_0000, '1, "calibration entry untouched");

  // Rule 1: unmapped, not aligned, converter not present, source not present
  for (int i = 0; i < 12; i++) begin
    logic [ApbAddrW-1:0] addr;
    case (i)
      0:  addr = 12'h00C;
      1:  addr = 12'h02C;
      2:  addr = 12'h04C;
      3:  addr = 12'h07C;
      4:  addr = 12'h0C0;
      5:  addr = 12'h1FC;
      6:  addr = 12'h011;
      7:  addr = 12'h802;
      8:  addr = 12'h700;
      9:  addr = 12'h7FC;
      10: addr = (NumConv < 8) ? conv_min_addr(NumConv) : 12'h0C4;
      default: addr = (NumChannels < 64) ? route_addr(NumChannels) : 12'h100;
    endcase
    read_refused(addr, "unmapped address");
    write_expect(addr, 32'h1, 1'b1, "unmapped address");
  end
  if (NumLasers < 64) begin
    read_refused(route_addr(64 + NumLasers), "route of a laser not present");
    write_expect(route_addr(128 + NumLasers), 32'h1, 1'b1, "route of a laser not present");
  end
  if (NumConv < 8) write_expect(conv_max_addr(NumConv), 32'h50, 1'b1, "converter not present");
  write_expect(12'h011, 32'h1, 1'b1, "CTRL address not aligned");
  read_expect(RegCtrl, 32'h0, '1, "CTRL unchanged by the refused write");

  // Rule 2: registers with no writable field
  write_expect(RegId, 32'h0, 1'b1, "ID");
  write_expect(RegBuild, 32'h0, 1'b1, "BUILD");
  write_expect(RegBuildDepth, 32'h0, 1'b1, "BUILD_DEPTH");
  write_expect(RegStatus, 32'hFFFF_FFFF, 1'b1, "STATUS");
  write_expect(RegIrqPending, 32'hFFFF_FFFF, 1'b1, "IRQ_PENDING");
  read_expect(RegId, 32'h4153_0103, '1, "ID unchanged");

  // Rule 3: strobes other than 0xF
  write_strobe(RegSettle, 32'h21, 4'h7, 1'b1, "SETTLE");
  write_strobe(RegSettle, 32'h21, 4'h0, 1'b1, "SETTLE");
  write_strobe(RegSettle, 32'h21, 4'h1, 1'b1, "SETTLE");
  write_strobe(RegIrqEnable, 32'h3, 4'h3, 1'b1, "IRQ_ENABLE");
  write_strobe(RegCtrl, 32'h1, 4'hE, 1'b1, "CTRL");
  read_expect(RegSettle, 32'd16, '1, "SETTLE unchanged");
  read_expect(RegIrqEnable, 32'h0, '1, "IRQ_ENABLE unchanged");

  // Rule 4: configuration while CTRL.RUN is 1
  setup_standard(0, 16);
  write_expect(RegSettle, 32'd20, 1'b1, "SETTLE with RUN 1");
  write_expect(RegFailLimit, 32'd5, 1'b1, "FAIL_LIMIT with RUN 1");
  write_expect(RegLockShare, 32'd2, 1'b1, "LOCK_SHARE with RUN 1");
  write_expect(conv_min_addr(0), 32'd30, 1'b1, "CONV_MIN with RUN 1");
  write_expect(conv_max_addr(0), 32'd300, 1'b1, "CONV_MAX with RUN 1");
  write_expect(route_addr(0), 32'h0, 1'b1, "route with RUN 1");
  write_expect(cal_addr(0), 32'h4000_0005, 1'b1, "calibration with RUN 1");
  write_expect(scan_addr(0), 32'h105, 1'b1, "scan list with RUN 1");
  read_expect(RegSettle, 32'd16, '1, "SETTLE unchanged");
  read_expect(RegFailLimit, 32'd4, '1, "FAIL_LIMIT unchanged");
  read_expect(RegLockShare, 32'd1, '1, "LOCK_SHARE unchanged");
  read_expect(conv_min_addr(0), 32'd24, '1, "CONV_MIN unchanged");
  read_expect(conv_max_addr(0), 32'd200, '1, "CONV_MAX unchanged");
  read_expect(route_addr(0), route_word(1'b1, route_conv_tb[0], route_mux_tb[0], 0), '1,
              "route unchanged");
  read_expect(cal_addr(0), 32'h4000_0000, '1, "calibration unchanged");
  read_expect(scan_addr(0), 32'h0, '1, "scan entry unchanged");

  // Registers that are always writable
  write_expect(RegScanCtrl, 32'h0, 1'b0, "SCAN_CTRL with RUN 1");
  write_expect(RegCommand, 32'h0, 1'b0, "COMMAND with RUN 1");
  write_expect(RegParityFlip, 32'h0, 1'b0, "PARITY_FLIP with RUN 1");
  write_expect(RegEvents, 32'h0, 1'b0, "EVENTS with RUN 1");
  write_expect(RegIrqEnable, 32'hFFFF_FFFF, 1'b0, "IRQ_ENABLE with RUN 1");
  write_expect(RegIrqEnable, 32'h0, 1'b0, "IRQ_ENABLE with RUN 1");
  write_expect(RegClamps, 32'h0, 1'b0, "CLAMPS with RUN 1");
  write_expect(RegTimeouts, 32'h0, 1'b0, "TIMEOUTS with RUN 1");

  // Rule 5 and rule 4 with RUN 0 and a job held (IDLE 0)
  k    = 0;
  chan = channel_on(k, 0);
  set_scan_run(1'b1);
  write_expect(RegScanLength, 32'd4, 1'b1, "SCAN_LENGTH with both RUN bits 1");
  write_expect(RegScanPeriod, 32'd5000, 1'b1, "SCAN_PERIOD with both RUN bits 1");
  set_scan_run(1'b0);
  write_expect(RegScanLength, 32'd4, 1'b0, "SCAN_LENGTH with SCAN_CTRL.RUN 0 and CTRL.RUN 1");
  write_expect(RegScanPeriod, 32'd60000, 1'b0, "SCAN_PERIOD with SCAN_CTRL.RUN 0 and CTRL.RUN 1");
  conv_time_lo[k] = 150;
  conv_time_hi[k] = 150;
  starts = watch_starts[k];
  lock_issue(chan);
  while (watch_starts[k] == starts) @(negedge clk_i);
  set_run(1'b0);
  set_scan_run(1'b1);
  read_expect(RegStatus, 32'h0, 32'h1, "IDLE 0 while a job converts");
  write_expect(RegSettle, 32'd20, 1'b1, "SETTLE with RUN 0 and IDLE 0");
  write_expect(route_addr(1), 32'h0, 1'b1, "route with RUN 0 and IDLE 0");
  write_expect(RegScanLength, 32'd5, 1'b1, "SCAN_LENGTH with SCAN_CTRL.RUN 1 and IDLE 0");
  wait_idle(1000);
  conv_time_lo[k] = 30;
  conv_time_hi[k] = 40;
  write_expect(RegScanLength, 32'd5, 1'b0, "SCAN_LENGTH with SCAN_CTRL.RUN 1, CTRL.RUN 0 and IDLE 1");
  write_expect(RegScanPeriod, 32'd7000, 1'b0, "SCAN_PERIOD with SCAN_CTRL.RUN 1, CTRL.RUN 0 and IDLE 1");
  write_expect(RegSettle, 32'd20, 1'b0, "SETTLE with RUN 0 and IDLE 1");
  set_scan_run(1'b0);
  read_expect(RegScanLength, 32'd5, '1, "SCAN_LENGTH written");
  read_expect(RegSettle, 32'd20, '1, "SETTLE written");

  // Rule 6: SCAN_LENGTH above 128
  write_expect(RegScanLength, 32'd129, 1'b1, "SCAN_LENGTH 129");
  write_expect(RegScanLength, 32'd255, 1'b1, "SCAN_LENGTH 255");
  read_expect(RegScanLength, 32'd5, '1, "SCAN_LENGTH unchanged");
  write_expect(RegScanLength, 32'd128, 1'b0, "SCAN_LENGTH 128");
  write_expect(RegScanLength, 32'd0, 1'b0, "SCAN_LENGTH 0");
  read_expect(RegScanLength, 32'd0, '1, "SCAN_LENGTH written");

  // Unused bits read as zero and writes to them are ignored
  write_expect(RegSettle, 32'hFFFF_0010, 1'b0, "SETTLE with unused bits");
  read_expect(RegSettle, 32'h0000_0010, '1, "SETTLE unused bits");
  write_expect(RegIrqEnable, 32'hFFFF_FFFF, 1'b0, "IRQ_ENABLE with unused bits");
  read_expect(RegIrqEnable, 32'h001F_0000 | (DataW'((1 << NumConv) - 1) * 32'h0101),
              '1, "IRQ_ENABLE reads its events only");
  write_expect(RegIrqEnable, 32'h0, 1'b0, "IRQ_ENABLE cleared");
endtask

// =============================================================================
// Stopping
// =============================================================================

// Every channel on converter 0, more than LockDepth of them, so that a
// request waits for its queue; CTRL.RUN cleared just after an end of
// conversion, with jobs queued, converting and in the pipeline
task automatic test_run_stop();
  int     pick;
  longint clear_cycle;
  longint eoc_seen;
  int     good_after;
  int     late_good;
  int     refused_after;
  bit     pipeline_out;
  logic [DataW-1:0] status;
  wait_init();
  setup_standard(0, 16);
  pause_run();
  for (int k = 0; k < NumConv; k++) for (int m = 0; m < NumInputs; m++) mux_wire[k][m] = -1;
  for (int c = 0; c < NumChannels; c++) set_route(c, 1'b1, 0, c % NumInputs, 0);
  for (int laser = 0; laser < NumLasers; laser++) begin
    pick = (NumConv > 1) ? 1 + laser % (NumConv - 1) : 0;
    set_route(64 + laser, 1'b1, pick, (NumConv > 1) ? laser : NumChannels + laser, 0);
    set_route(128 + laser, 1'b1, pick, (NumConv > 1) ? NumInputs / 2 + laser % (NumInputs / 2) : 0, 0);
  end
  write_ok(RegScanPeriod, 1000);
  set_scan_run(1'b1);
  resume_run();
  for (int c = 0; c < NumChannels; c++) lock_enable[c] = 1'b1;
  lock_gap_lo  = 0;
  lock_gap_hi  = 0;
  lock_timeout = 1_000_000;
  wait_cycles(3000);

  // Ready low for a full queue, then the next end of conversion
  while (lock_req_ready_o === 1'b1) @(negedge clk_i);
  eoc_seen = watch_eoc[0];
  while (watch_eoc[0] == eoc_seen) @(negedge clk_i);
  eoc_seen = watch_eoc[0];
  set_run(1'b0);
  clear_cycle = access_cycle();
  reg_read(RegStatus, status);
  expect_true(status[0] == 1'b0, "STATUS.IDLE high with jobs held after the stop");
  expect_true(status[2] == 1'b0, "SCAN_ACTIVE still high after CTRL.RUN was cleared");

  // Responses from here: good ones only for requests transferred before the
  // clear, errors for every request transferred after it
  good_after    = 0;
  late_good     = 0;
  pipeline_out  = 1'b0;
  refused_after = 0;
  begin
    int     last_count [256];
    longint stop_at;
    foreach (last_count[t]) last_count[t] = watch_tag_count[t];
    stop_at = cycle + 2000;
    while (cycle < stop_at) begin
      @(negedge clk_i);
      foreach (last_count[t]) begin
        if (watch_tag_count[t] != last_count[t]) begin
          last_count[t] = watch_tag_count[t];
          if (!watch_tag_error[t]) begin
            good_after++;
            if (watch_tag_xfer[t] >= clear_cycle) late_good++;
            if (watch_tag_rsp[t] <= clear_cycle + 12 && watch_tag_rsp[t] > clear_cycle) begin
              pipeline_out = 1'b1;
            end
          end else if (watch_tag_xfer[t] >= clear_cycle) begin
            refused_after++;
          end
        end
      end
    end
  end
  lock_hold = 1'b1;
  for (int c = 0; c < NumChannels; c++) lock_enable[c] = 1'b0;
  while (lock_port_chan.size() != 0) wait_cycles(1);
  wait_idle(20000);
  expect_true(late_good == 0, $sformatf("%0d requests transferred after the clear answered good", late_good));
  expect_true(good_after >= 10, $sformatf("only %0d accepted jobs finished after the clear", good_after));
  expect_true(refused_after >= 10, $sformatf("only %0d requests refused after the clear", refused_after));
  expect_true(pipeline_out, "no good response left the pipeline just after the clear");
  expect_true(u_sb.lock_open() == 0, "accepted jobs still open");
  note($sformatf("run stop: %0d accepted jobs finished after CTRL.RUN was cleared, %0d later requests refused",
                 good_after, refused_after));
  lock_hold = 1'b0;
endtask

// SCAN_CTRL.RUN (then CTRL.RUN) cleared in mid-pass: undispatched entries
// are dropped, jobs in a slot finish, the next pass starts at entry 0
task automatic test_scan_stop();
  int k;
  int entries;
  int lasers [$];
  int kinds  [$];
  wait_init();
  setup_standard(0, 16);
  k = $urandom_range(NumConv - 1);
  pause_run();
  for (int src = 64; src < 192; src++) begin
    if (source_present(src) && route_conv_tb[src] == k && lasers.size() < 10) begin
      lasers.push_back(src % 64);
      kinds.push_back(src >= 128);
    end
  end
  entries = lasers.size();
  foreach (lasers[i]) set_scan(i, lasers[i], kinds[i]);
  write_ok(RegScanLength, entries);
  write_ok(RegScanPeriod, 24'hFF_FFFF);
  resume_run();

  for (int round = 0; round < 2; round++) begin
    int got;
    safe_log.delete();
    set_scan_run(1'b1);
    while (safe_log.size() < 3) @(negedge clk_i);
    if (round == 0) set_scan_run(1'b0);
    else set_run(1'b0);
    wait_cycles(400);
    got = safe_log.size();
    expect_true(got >= 3 && got <= 5 && got < entries,
                $sformatf("%0d samples of %0d entries after the stop in mid-pass", got, entries));
    foreach (safe_log[i]) begin
      expect_true(safe_log[i].laser == lasers[i] && safe_log[i].kind == kinds[i] && !safe_log[i].error,
                  $sformatf("sample %0d is laser %0d kind %0d, expected entry %0d", i, safe_log[i].laser,
                            safe_log[i].kind, i));
    end
    wait_idle(2000);
    set_scan_run(1'b0);
    if (round == 1) set_run(1'b1);
    wait_idle(2000);

    // Running again starts from the first entry
    safe_log.delete();
    set_scan_run(1'b1);
    while (safe_log.size() < entries && cycle < first_cycle + 400000) @(negedge clk_i);
    set_scan_run(1'b0);
    wait_cycles(200);
    expect_true(safe_log.size() == entries, $sformatf("%0d samples of a full pass of %0d", safe_log.size(),
                                                      entries));
    foreach (safe_log[i]) begin
      expect_true(i < entries && safe_log[i].laser == lasers[i] && safe_log[i].kind == kinds[i],
                  $sformatf("after the restart sample %0d is laser %0d kind %0d, expected entry %0d",
                            i, safe_log[i].laser, safe_log[i].kind, i));
    end
  end
endtask

// =============================================================================
// Design review cases
// =============================================================================

// AS-01: a list in laser order with the routes grouped by converter. Each
// converter's entries go out without waiting on another's slot.
task automatic test_as01_scan_grouped();
  int     per_conv;
  int     base;
  int     period;
  int     bound;
  int     job;
  longint pass_start;
  int     worst_first;
  int     worst_pass;
  bit     laser_input [NumConv][NumInputs];
  wait_init();
  setup_standard(0, 16);
  per_conv = (NumLasers + NumConv - 1) / NumConv;
  base     = NumInputs - 2 * per_conv;
  period   = 4000;
  pause_run();
  foreach (laser_input[k, m]) laser_input[k][m] = 1'b0;
  for (int laser = 0; laser < NumLasers; laser++) begin
    int k;
    int m;
    k = laser / per_conv;
    m = base + 2 * (laser % per_conv);
    set_route(64 + laser, 1'b1, k, m, 0);
    set_route(128 + laser, 1'b1, k, m + 1, 0);
    laser_input[k][m]     = 1'b1;
    laser_input[k][m + 1] = 1'b1;
    set_scan(2 * laser, laser, 1'b0);
    set_scan(2 * laser + 1, laser, 1'b1);
  end
  for (int c = 0; c < NumChannels; c++) begin
    if (route_mux_tb[c] >= base) set_route(c, 1'b0, route_conv_tb[c], route_mux_tb[c], 0);
  end
  write_ok(RegScanLength, 2 * NumLasers);
  write_ok(RegScanPeriod, period);
  resume_run();
  for (int c = 0; c < NumChannels; c++) lock_enable[c] = route_en_tb[c];
  lock_gap_lo  = 0;
  lock_gap_hi  = 0;
  lock_timeout = 1_000_000;
  wait_cycles(300);

  log_clear();
  log_on = 1'b1;
  set_scan_run(1'b1);
  pass_start = access_cycle();
  wait_cycles(3 * period);
  log_on = 1'b0;
  set_scan_run(1'b0);

  job   = 0;
  for (int k = 0; k < NumConv; k++) if (job_time(k, 16, 0) > job) job = job_time(k, 16, 0);
  bound = (2 * per_conv * 2 + 1) * job;
  worst_first = 0;
  worst_pass  = 0;
  for (int pass = 0; pass < 3; pass++) begin
    longint from;
    longint last;
    from = pass_start + pass * period;
    last = from;
    for (int k = 0; k < NumConv; k++) begin
      longint first;
      int     taken;
      first = -1;
      taken = 0;
      for (int i = 0; i < log_start[k].size(); i++) begin
        if (log_start[k][i] >= from && log_start[k][i] < from + period &&
            laser_input[k][log_sel[k][i]]) begin
          if (first < 0) first = log_start[k][i];
          if (log_start[k][i] > last) last = log_start[k][i];
          taken++;
        end
      end
      if (k * per_conv >= NumLasers) continue;
      expect_true(first >= 0 && taken == 2 * per_conv,
                  $sformatf("pass %0d: converter %0d took %0d of its %0d entries", pass, k, taken,
                            2 * per_conv));
      if (first - from > worst_first) worst_first = int'(first - from);
    end
    if (last - from > worst_pass) worst_pass = int'(last - from);
  end
  expect_true(worst_first <= 2 * job,
              $sformatf("a converter's first entry started %0d cycles after its pass, J is %0d", worst_first, job));
  expect_true(worst_pass <= bound,
              $sformatf("a pass took %0d cycles to its last start, scan bound %0d", worst_pass, bound));
  expect_count(RegOverruns, 0, "no late pass");
  $display("SUMMARY as01_scan_grouped: %0d entries a converter, first entry of every converter within %0d cycles of the pass start (J %0d), last entry started %0d cycles after it, scan bound (m (LOCK_SHARE + 1) + 1) J = %0d",
           2 * per_conv, worst_first, job, worst_pass, bound);
endtask

// AS-02: calibration reads every third cycle under full result load
task automatic test_as02_cal_reads();
  int worst_waits;
  int reads;
  int window;
  wait_init();
  setup_standard(0, 0);
  for (int k = 0; k < NumConv; k++) begin
    conv_time_lo[k] = 24;
    conv_time_hi[k] = 24;
  end
  write_ok(RegScanPeriod, 1200);
  set_scan_run(1'b1);
  for (int c = 0; c < NumChannels; c++) lock_enable[c] = 1'b1;
  lock_gap_lo  = 0;
  lock_gap_hi  = 0;
  lock_timeout = 1_000_000;
  wait_cycles(2000);

  flow_reset();
  flow_on     = 1'b1;
  worst_waits = 0;
  reads       = 0;
  window      = cycle;
  cal_reads(6000, worst_waits, reads);
  window  = int'(cycle) - window;
  flow_on = 1'b0;
  for (int c = 0; c < NumChannels; c++) lock_enable[c] = 1'b0;

  expect_true(flow_count > 1000, $sformatf("only %0d results measured", flow_count));
  expect_true(flow_unmatched <= NumConv + 2, $sformatf("%0d outputs matched no end of conversion", flow_unmatched));
  expect_true(flow_stalls == 0,
              $sformatf("%0d cycles without a result while one waited 10 cycles or more", flow_stalls));
  expect_true(flow_worst <= NumConv + 11, $sformatf("worst result latency %0d, bound %0d", flow_worst, NumConv + 11));
  expect_true(flow_alone_worst <= 10, $sformatf("worst latency of a result alone %0d, bound 10", flow_alone_worst));
  expect_true(worst_waits <= NumConv + 2, $sformatf("calibration read took %0d wait states", worst_waits));
  expect_true(u_sb.worst_result_latency() <= NumConv + 11, "scoreboard result latency above NumConv + 11");
  $display("SUMMARY as02_cal_reads: %0d calibration reads in %0d cycles, worst %0d wait states (bound %0d)",
           reads, window, worst_waits, NumConv + 2);
  $display("SUMMARY as02_cal_reads: %0d results, %0d cycles with a result, longest run of %0d cycles with one a cycle, %0d stalls",
           flow_count, flow_outputs, flow_run_best, flow_stalls);
  $display("SUMMARY as02_cal_reads: result latency worst %0d (bound NumConv + 11 = %0d), alone worst %0d of %0d results (bound 10)",
           flow_worst, NumConv + 11, flow_alone_worst, flow_alone_count);
endtask

// AS-03: a converter stopped, the lock client timing out faster than the
// converter fails. The client timeout lies above the lock latency bound of
// the healthy converters, so that only the stopped converter's requests
// time out.
task automatic test_as03_stopped_conv();
  int k;
  int healthy_bad;
  int healthy_idle;
  int stopped_bad;
  wait_init();
  setup_standard(0, 16);
  k = $urandom_range(NumConv - 1);
  pause_run();
  write_ok(RegFailLimit, 8);
  write_ok(RegScanPeriod, 3000);
  resume_run();
  set_scan_run(1'b1);
  for (int c = 0; c < NumChannels; c++) lock_enable[c] = 1'b1;
  lock_gap_lo  = 600;
  lock_gap_hi  = 800;
  lock_timeout = 1200;
  wait_cycles(2000);

  // Counted from when the conversion in progress at the stop has ended
  conv_fault[k]       = FaultStop;
  conv_fault_count[k] = -1;
  wait_cycles(conv_time_hi[k] + NumConv + 16);
  for (int c = 0; c < 64; c++) begin
    watch_good[c] = 0;
    watch_bad[c]  = 0;
  end
  watch_ready_worst = 0;
  watch_ready_low   = 0;
  wait_cycles(9000);
  expect_failed(k, 1'b1, "stopped converter FAILED");
  wait_cycles(3000);
  for (int c = 0; c < NumChannels; c++) lock_enable[c] = 1'b0;
  wait_cycles(1500);

  healthy_bad  = 0;
  healthy_idle = 0;
  stopped_bad  = 0;
  for (int c = 0; c < NumChannels; c++) begin
    if (route_conv_tb[c] == k) begin
      stopped_bad += watch_bad[c];
      expect_true(watch_good[c] == 0, $sformatf("channel %0d of the stopped converter answered good", c));
    end else begin
      healthy_bad += watch_bad[c];
      if (watch_good[c] < 5) healthy_idle++;
    end
  end
  expect_true(healthy_bad == 0, $sformatf("%0d error responses on channels of healthy converters", healthy_bad));
  expect_true(healthy_idle == 0, $sformatf("%0d healthy channels answered fewer than 5 times", healthy_idle));
  expect_true(stopped_bad > 0, "no error response on the stopped converter's channels");
  expect_true(lock_unmatched > 0, "no response to a request that the client had dropped");
  expect_true(watch_ready_worst <= NumConv + 4,
              $sformatf("lock_req_ready_o low for %0d cycles in a row", watch_ready_worst));
  $display("SUMMARY as03_stopped_conv: converter %0d stopped, %0d error responses on its channels, %0d of them to requests the client had dropped, 0 on healthy channels",
           k, stopped_bad, lock_unmatched);
  $display("SUMMARY as03_stopped_conv: lock_req_ready_o low %0d cycles in all, at most %0d in a row",
           watch_ready_low, watch_ready_worst);
  conv_fault[k]       = FaultNone;
  conv_fault_count[k] = 0;
  restart(k);
endtask

// AS-04: late ends after an abort, an ignored abort, spurious ends before
// and inside the window. A good sample always carries its own source's
// level, except in the cases that the specification names as undetectable.
real as04_level [192];
bit  as04_exempt;
int  as04_checked;
int  as04_rounds;

initial foreach (as04_level[s]) as04_level[s] = -1.0;

always @(posedge clk_i) begin
  if (out_of_reset() && !as04_exempt) begin
    int src;
    src = -1;
    if (lock_rsp_valid_o === 1'b1 && lock_rsp_error_o !== 1'b1) src = int'(lock_rsp_tag_o) >> 2;
    if (safe_valid_o === 1'b1 && safe_error_o !== 1'b1) src = (safe_kind_o ? 128 : 64) + int'(safe_laser_o);
    if (src >= 0 && as04_level[src] >= 0.0) begin
      int data;
      data = (lock_rsp_valid_o === 1'b1) ? int'(lock_rsp_data_o) : int'(safe_data_o);
      as04_checked++;
      if (abs_int(data - int'(as04_level[src])) > 4) begin
        fail($sformatf("source %0d delivered the good sample %0d, its level is %0d", src, data,
                       int'(as04_level[src])));
      end
    end
  end
end

// One faulted conversion at the converter, with the second channel's
// request waiting behind it when asked. The scan runs beside the lock
// requests, so the fault lands on the lock job or on the laser's job,
// whichever starts first, and that job must end with an error.
task automatic as04_round(int k, int chan, int second, conv_fault_e kind, int delay, bit queue_second,
                          string what);
  longint prior;
  longint scan_errors;
  int     tag;
  int     seen;
  int     second_tag;
  int     second_seen;
  int     faulted_sel;
  longint start;
  as04_rounds++;
  conv_fault[k]       = kind;
  conv_fault_count[k] = 1;
  conv_fault_delay[k] = delay;
  prior       = watch_starts[k];
  scan_errors = u_sb.safety_error_samples();
  lock_issue(chan);
  tag  = lock_live_tag[chan];
  seen = watch_tag_count[tag];
  while (watch_starts[k] == prior) @(negedge clk_i);
  faulted_sel = watch_start_sel[k];
  if (queue_second) begin
    lock_issue(second);
    second_tag  = lock_live_tag[second];
    second_seen = watch_tag_count[second_tag];
  end
  start = cycle;
  while (watch_tag_count[tag] == seen || (queue_second && watch_tag_count[second_tag] == second_seen) ||
         (faulted_sel != route_mux_tb[chan] && u_sb.safety_error_samples() == scan_errors)) begin
    @(negedge clk_i);
    if (cycle - start > 6 * window_max_tb[k] + 400) fail($sformatf("%s (delay %0d): no response", what, delay));
  end
  if (faulted_sel == route_mux_tb[chan]) begin
    expect_true(watch_tag_error[tag], $sformatf("%s (delay %0d): the faulted lock job answered good",
                                                what, delay));
  end else begin
    expect_true(u_sb.safety_error_samples() == scan_errors + 1,
                $sformatf("%s (delay %0d): the faulted safety job gave no error sample", what, delay));
  end
  conv_fault_delay[k] = -1;
  wait_cycles(3 * window_max_tb[k] + 100);
  ask_good(chan, 4 * window_max_tb[k] + 400, {what, ": next request"});
endtask

task automatic test_as04_late_ends();
  int k;
  int chan;
  int second;
  int laser;
  int wmin;
  int wmax;
  wait_init();
  setup_standard(0, 16);
  k      = $urandom_range(NumConv - 1);
  chan   = channel_on(k, 0);
  second = channel_on(k, 1);
  laser  = -1;
  for (int l = 0; l < NumLasers; l++) if (laser < 0 && route_conv_tb[64 + l] == k) laser = l;
  as04_level[chan]   = 0.1 * real'(AdcMax);
  as04_level[second] = 0.35 * real'(AdcMax);
  source_set(chan, as04_level[chan]);
  source_set(second, as04_level[second]);
  pause_run();
  write_ok(RegFailLimit, 255);
  if (laser >= 0) begin
    as04_level[64 + laser] = 0.9 * real'(AdcMax);
    source_set(64 + laser, as04_level[64 + laser]);
    set_scan(0, laser, 1'b0);
    write_ok(RegScanLength, 1);
    write_ok(RegScanPeriod, 700);
  end
  resume_run();
  if (laser >= 0) set_scan_run(1'b1);
  wmin = window_min_tb[k];
  wmax = window_max_tb[k];
  wait_converter_free(k);
  ask_good(chan, 2000, "first request");

  // Late ends after an abort fall in the quiet period, or early in the
  // window of the conversion that waited for its end
  for (int i = 0; i < 6; i++) begin
    int delay;
    case (i)
      0: delay = 1;
      1: delay = 7;
      2: delay = wmax / 2;
      3: delay = wmax;
      4: delay = wmax + 3;
      default: delay = wmax + 17;
    endcase
    as04_round(k, chan, second, FaultLateEnd, delay, 1'b0, "late end after an abort");
    as04_round(k, chan, second, FaultLateEnd, delay, 1'b1, "late end after an abort, a job waiting");
  end

  // Ignored aborts ending up to 2 w_max + w_min + 1 after their start
  for (int i = 0; i < 4; i++) begin
    int delay;
    case (i)
      0: delay = wmax + 2;
      1: delay = 2 * wmax;
      2: delay = 2 * wmax + 20;
      default: delay = 2 * wmax + wmin + 1;
    endcase
    as04_round(k, chan, second, FaultIgnoreAbort, delay, 1'b0, "ignored abort");
    as04_round(k, chan, second, FaultIgnoreAbort, delay, 1'b1, "ignored abort, a job waiting");
  end

  // Spurious ends before the window
  as04_round(k, chan, second, FaultEarlyEnd, 1, 1'b0, "end before the window");
  as04_round(k, chan, second, FaultEarlyEnd, wmin - 1, 1'b1, "end before the window, a job waiting");

  // Named undetectable: a spurious end inside the window is the result
  conv_time_lo[k] = wmin + 20;
  conv_time_hi[k] = wmin + 20;
  as04_exempt     = 1'b1;
  conv_fault[k]       = FaultSpuriousIn;
  conv_fault_count[k] = 1;
  conv_fault_delay[k] = wmin + 5;
  ask_good(chan, 2000, "spurious end inside the window");
  conv_fault_delay[k] = -1;
  wait_cycles(2 * wmax);
  as04_exempt     = 1'b0;
  conv_time_lo[k] = 30;
  conv_time_hi[k] = 40;
  ask_good(chan, 2000, "request after the undetectable case");

  if (laser >= 0) set_scan_run(1'b0);
  expect_true(as04_checked > 20, $sformatf("only %0d good samples checked for their level", as04_checked));
  $display("SUMMARY as04_late_ends: %0d good samples of the faulted converter carried their own level through %0d rounds of late ends, ignored aborts and early ends, %0d spurious ends seen, 1 in-window end taken as the named undetectable case",
           as04_checked, as04_rounds, u_sb.spurious_seen());
  foreach (as04_level[s]) as04_level[s] = -1.0;
endtask

// AS-05: calibration extremes at AdcW 16, expected from the model's formula
typedef struct {
  int src;
  int mean;
  int offset;
  int gain;
} extreme_t;

task automatic test_as05_cal_extremes();
  extreme_t cases [$];
  int     clamps;
  int     lasers;
  mpsn_adcseq_model_pkg::adcseq_model model;
  wait_init();
  setup_standard(0, 16);
  model = u_sb.model;
  cases.push_back('{0, AdcMax, -1, 'hFFFF});
  cases.push_back('{1, AdcMax, -32768, 'hFFFF});
  cases.push_back('{2, AdcMax, -1, 'h4000});
  cases.push_back('{3, 0, 32767, 'hFFFF});
  cases.push_back('{4, 0, 32767, 'h4000});
  cases.push_back('{5, AdcMax, 32767, 'h7FFF});
  cases.push_back('{6, 0, -32768, 'h4000});
  cases.push_back('{7, AdcMax, -32768, 'h0001});
  cases.push_back('{8, AdcMax, 0, 'hFFFF});
  cases.push_back('{9, 0, 0, 'hFFFF});
  cases.push_back('{128 + 0, AdcMax, -1, 'hFFFF});
  cases.push_back('{128 + 1, AdcMax, -32768, 'hFFFF});
  cases.push_back('{64 + 2, 0, 32767, 'hFFFF});
  cases.push_back('{64 + 3, AdcMax, -1, 'h4000});
  pause_run();
  lasers = 0;
  foreach (cases[i]) begin
    source_set(cases[i].src, (cases[i].mean == 0) ? -50.0 : real'(AdcMax) + 50.0);
    set_cal(cases[i].src, cases[i].offset, cases[i].gain);
    if (cases[i].src >= 64) begin
      set_scan(lasers, cases[i].src % 64, cases[i].src >= 128);
      lasers++;
    end
  end
  write_ok(RegScanLength, lasers);
  write_ok(RegScanPeriod, 24'hFF_FFFF);
  resume_run();
  clear_counts();
  cal_watch_start();

  clamps = 0;
  safe_log.delete();
  set_scan_run(1'b1);
  foreach (cases[i]) begin
    bit     error;
    bit     clamped;
    int     data;
    int     want;
    longint latency;
    want = model.calibrate(cases[i].mean, cases[i].offset, cases[i].gain, clamped);
    if (clamped) clamps++;
    if (cases[i].src >= 64) continue;
    ask(cases[i].src, 2000, error, data, latency);
    expect_true(!error && data == want,
                $sformatf("mean %0d offset %0d gain %04h: error %b data %0d, formula %0d", cases[i].mean,
                          cases[i].offset, cases[i].gain, error, data, want));
  end
  while (safe_log.size() < lasers && cycle < first_cycle + 40000) @(negedge clk_i);
  set_scan_run(1'b0);
  expect_true(safe_log.size() == lasers, $sformatf("%0d safety samples of %0d", safe_log.size(), lasers));
  foreach (safe_log[i]) begin
    int src;
    src = (safe_log[i].kind ? 128 : 64) + safe_log[i].laser;
    foreach (cases[j]) begin
      if (cases[j].src == src) begin
        bit clamped;
        int want;
        want = model.calibrate(cases[j].mean, cases[j].offset, cases[j].gain, clamped);
        expect_true(!safe_log[i].error && safe_log[i].data == want,
                    $sformatf("laser %0d kind %0d: error %b data %0d, formula %0d", safe_log[i].laser,
                              safe_log[i].kind, safe_log[i].error, safe_log[i].data, want));
      end
    end
  end
  expect_count(RegClamps, clamps, "CLAMPS counts every clamped extreme");
  $display("SUMMARY as05_cal_extremes: %0d extremes at AdcW %0d equal to the formula, %0d of them clamped",
           cases.size(), AdcW, clamps);
  cal_watch_finish("as05_cal_extremes");
endtask

// =============================================================================
// Resets
// =============================================================================

task automatic test_reset_mid();
  longint first_start;
  int     chan;
  wait_init();
  setup_standard(1, 16);
  write_ok(RegScanPeriod, 1500);
  set_scan_run(1'b1);
  for (int c = 0; c < NumChannels; c++) lock_enable[c] = 1'b1;
  lock_gap_lo  = 0;
  lock_gap_hi  = 50;
  lock_timeout = 1_000_000;
  wait_cycles(3000 + $urandom_range(500));
  expect_true(u_sb.lock_open() > 0, "no request in flight at the reset");

  // Reset alone, in mid-traffic
  lock_hold = 1'b1;
  reset_block(4);
  for (int c = 0; c < NumChannels; c++) lock_enable[c] = 1'b0;
  lock_hold = 1'b0;
  read_expect(RegStatus, 32'h3, '1, "STATUS after reset");
  read_expect(RegCtrl, 32'h0, '1, "CTRL after reset");
  read_expect(RegScanCtrl, 32'h0, '1, "SCAN_CTRL after reset");
  read_expect(RegSettle, 32'd16, '1, "SETTLE after reset");
  read_expect(RegScanPeriod, 32'd45000, '1, "SCAN_PERIOD after reset");
  read_expect(conv_max_addr(0), 32'd4000, '1, "CONV_MAX after reset");
  read_expect(route_addr(0), 32'h0, '1, "route entry after reset");
  read_expect(RegLockErrors, 32'h0, '1, "counter after reset");
  // Conversions that ran through the reset end in the reset quiet period
  read_expect(RegEvents, 32'h0, ~(DataW'(1) << EvSpurious), "EVENTS after reset");
  wait_init();
  read_expect(cal_addr(3), 32'h4000_0000, '1, "calibration entry after initialization");

  // Converters stay quiet for CONV_MAX after the first cycle out of reset
  for (int c = 0; c < NumChannels; c++) begin
    set_route(c, 1'b1, c % NumConv, c / NumConv, 0);
  end
  set_run(1'b1);
  for (int c = 0; c < NumChannels && c < 2 * NumConv; c++) lock_issue(c);
  first_start = -1;
  while (lock_pending() != 0 && cycle < first_cycle + 8000) begin
    @(negedge clk_i);
    for (int k = 0; k < NumConv; k++) begin
      if (watch_start[k] >= first_cycle && (first_start < 0 || watch_start[k] < first_start)) begin
        first_start = watch_start[k];
      end
    end
  end
  expect_true(lock_pending() == 0, "requests after the reset unanswered");
  expect_true(first_start >= first_cycle + 4000,
              $sformatf("first start %0d cycles after the reset, CONV_MAX is 4000", first_start - first_cycle));
  chan = 0;
  ask_good(chan, 2000, "request after the reset");
  note($sformatf("reset in mid-traffic: first start %0d cycles after the first cycle out of reset",
                 first_start - first_cycle));
endtask

// An APB access and a lock request in the first cycle out of reset: with
// the access phase in that cycle, then with the setup phase in it
task automatic test_reset_first();
  logic [DataW-1:0] data;
  bit               error;
  int               waits;
  int               refused;
  wait_init();
  refused = 0;
  for (int round = 0; round < 4; round++) begin
    int edges;
    edges = 1 + $urandom_range(7);

    // Reset, returning two cycles before the first cycle out of it
    @(negedge clk_i);
    #(0.3 * Period);
    rst_ni = 1'b0;
    models_reset();
    repeat (edges) @(posedge clk_i);
    #(0.4 * Period);
    rst_ni      = 1'b1;
    first_cycle = cycle + 3;
    watch_first_xfer = -1;
    do @(negedge clk_i); while (cycle < first_cycle - 2 + round % 2);

    lock_issue(round % NumChannels);
    apb_access(1'b0, (round < 2) ? RegId : RegStatus, '0, 4'h0, data, error, waits);
    // A setup phase in reset costs exactly one wait state
    expect_true(!error && waits == ((round % 2 == 0) ? 1 : 0),
                $sformatf("access with its %s phase in the first cycle: error %b, %0d wait states",
                          (round % 2 == 0) ? "access" : "setup", error, waits));
    if (round < 2) begin
      expect_true(data == 32'h4153_0103, $sformatf("ID read in the first cycle returned %08h", data));
    end else begin
      expect_true(data[1] == 1'b1 && data[23:16] == 8'h0,
                  $sformatf("STATUS read in the first cycle returned %08h", data));
    end
    wait_cycles(40);
    expect_true(watch_first_xfer == first_cycle,
                $sformatf("lock request transferred in cycle %0d, first cycle out of reset %0d",
                          watch_first_xfer, first_cycle));
    expect_true(lock_pending() == 0, "lock request of the first cycle unanswered");
    expect_true(lock_answered_error > refused, "lock request with CTRL.RUN 0 not refused");
    refused = int'(lock_answered_error);
    read_expect(RegLockErrors, 32'h1, '1, "LOCK_ERRORS after the refused request");
  end

  // A write in the first cycle takes effect
  reset_block(3);
  write_ok(RegIrqEnable, 32'h0001_0000);
  read_expect(RegIrqEnable, 32'h0001_0000, '1, "write in the first cycle out of reset");
  wait_init();
  setup_standard(0, 16);
  ask_good(0, 2000, "request after the resets");
endtask

// =============================================================================
// Budgets and targets
// =============================================================================

// Result pipeline: alone within 10 cycles, NumConv + 11 always, one a cycle
// sustained, with host calibration reads running
task automatic test_target_pipeline();
  int  worst_waits;
  int  reads;
  int  alone_worst;
  int  alone_count;
  wait_init();
  setup_standard(0, 16);

  // Alone: one request at a time, half of them with calibration reads running
  flow_reset();
  flow_on     = 1'b1;
  worst_waits = 0;
  reads       = 0;
  for (int i = 0; i < 120; i++) begin
    if (i < 60) begin
      ask_good($urandom_range(NumChannels - 1), 2000, "lone request");
    end else begin
      fork
        ask_good($urandom_range(NumChannels - 1), 2000, "lone request");
        cal_reads(12, worst_waits, reads);
      join
    end
  end
  alone_worst = int'(flow_alone_worst);
  alone_count = int'(flow_alone_count);
  expect_true(alone_count >= 100, $sformatf("only %0d results alone", alone_count));
  expect_true(alone_worst <= 10, $sformatf("a result alone took %0d cycles, target 10", alone_worst));
  expect_true(u_sb.alone_results() >= 100,
              $sformatf("the scoreboard checked only %0d results alone", u_sb.alone_results()));

  // Full load with reads
  write_ok(RegScanPeriod, 1000);
  set_scan_run(1'b1);
  for (int c = 0; c < NumChannels; c++) lock_enable[c] = 1'b1;
  lock_gap_lo  = 0;
  lock_gap_hi  = 0;
  lock_timeout = 1_000_000;
  wait_cycles(500);
  flow_reset();
  cal_reads(4000, worst_waits, reads);
  flow_on = 1'b0;
  for (int c = 0; c < NumChannels; c++) lock_enable[c] = 1'b0;
  set_scan_run(1'b0);
  expect_true(flow_stalls == 0, $sformatf("%0d cycles without a result while one waited", flow_stalls));
  expect_true(flow_worst <= NumConv + 11, $sformatf("result latency %0d, target %0d", flow_worst, NumConv + 11));
  expect_true(worst_waits <= NumConv + 2, $sformatf("calibration read waits %0d", worst_waits));
  $display("SUMMARY target_pipeline: end of conversion to port alone worst %0d cycles over %0d results (target 10), with %0d calibration reads running",
           alone_worst, alone_count, reads);
  $display("SUMMARY target_pipeline: under load worst %0d cycles over %0d results (target NumConv + 11 = %0d), %0d stalls, longest run of %0d results in consecutive cycles",
           flow_worst, flow_count, NumConv + 11, flow_stalls, flow_run_best);
endtask

// Converter use: the next job starts within 3 cycles of the previous end,
// plus SETTLE when the select changes; averaging conversions within 2
task automatic test_target_restart();
  int     k;
  int     a;
  int     b;
  int     worst_same;
  int     worst_change;
  int     worst_avg;
  int     count_same;
  int     count_change;
  int     settle;
  wait_init();
  settle = 12;
  setup_standard(0, settle);
  k = $urandom_range(NumConv - 1);
  a = channel_on(k, 0);
  b = channel_on(k, 1);
  pause_run();
  set_route(b, 1'b1, k, route_mux_tb[b], 2);
  resume_run();
  worst_same   = 0;
  worst_change = 0;
  worst_avg    = 0;
  count_same   = 0;
  count_change = 0;

  // Same select: a second request of the channel queued while the first converts
  for (int i = 0; i < 20; i++) begin
    longint prior;
    longint eoc;
    longint start;
    prior = watch_starts[k];
    lock_issue(a);
    while (watch_starts[k] == prior) @(negedge clk_i);
    wait_cycles(5);
    lock_issue(a);
    eoc = watch_eoc[k];
    while (watch_eoc[k] == eoc) @(negedge clk_i);
    eoc = watch_eoc[k];
    first_start_after(k, eoc, 500, start);
    expect_true(watch_start_sel[k] == route_mux_tb[a], "queued job of the same input not taken next");
    if (start - eoc > worst_same) worst_same = int'(start - eoc);
    count_same++;
    wait_cycles(100);
  end

  // Select change: both channels asking without a gap, b averaging 4
  log_clear();
  log_on = 1'b1;
  lock_enable[a] = 1'b1;
  lock_enable[b] = 1'b1;
  lock_gap_lo    = 0;
  lock_gap_hi    = 0;
  lock_timeout   = 1_000_000;
  wait_cycles(6000);
  lock_enable[a] = 1'b0;
  lock_enable[b] = 1'b0;
  log_on = 1'b0;
  wait_cycles(400);
  for (int i = 1; i < log_start[k].size(); i++) begin
    longint previous_end;
    previous_end = -1;
    for (int j = 0; j < log_eoc[k].size(); j++) if (log_eoc[k][j] < log_start[k][i]) previous_end = log_eoc[k][j];
    if (previous_end < log_start[k][i - 1]) continue;
    if (log_sel[k][i] == log_sel[k][i - 1] && log_sel[k][i] == route_mux_tb[b]) begin
      if (log_start[k][i] - previous_end > worst_avg) worst_avg = int'(log_start[k][i] - previous_end);
    end else if (log_sel[k][i] != log_sel[k][i - 1]) begin
      if (log_start[k][i] - previous_end - settle > worst_change) begin
        worst_change = int'(log_start[k][i] - previous_end - settle);
      end
      count_change++;
    end
  end
  expect_true(count_change > 20, $sformatf("only %0d jobs after a select change", count_change));
  expect_true(worst_same <= 3, $sformatf("same input restarted %0d cycles after the end, target 3", worst_same));
  expect_true(worst_change <= 3, $sformatf("changed input restarted %0d cycles after the end plus SETTLE, target 3",
                                           worst_change));
  expect_true(worst_avg <= 2, $sformatf("averaging conversion started %0d cycles after the previous end, bound 2",
                                        worst_avg));
  $display("SUMMARY target_restart: next job within %0d cycles of the end with the same select (%0d jobs), within SETTLE + %0d with a select change (%0d jobs), target 3; averaging conversions within %0d (bound 2)",
           worst_same, count_same, worst_change, count_change, worst_avg);
endtask

// Exactly once through stops, spurious ends, parity errors, RUN changes and
// failures: every transferred request answered once, every dispatched entry
// sampled once
task automatic test_target_once();
  int stuck;
  wait_init();
  setup_standard(1, 16);
  pause_run();
  write_ok(RegParityFlip, 32'h1);
  set_route(5, 1'b1, route_conv_tb[5], route_mux_tb[5], 0);
  set_route(64 + 1, 1'b1, route_conv_tb[65], route_mux_tb[65], 0);
  write_ok(RegParityFlip, 32'h2);
  set_cal(6, 0, 'h4000);
  set_cal(128 + 2, 0, 'h4000);
  write_ok(RegParityFlip, 32'h0);
  write_ok(RegScanPeriod, 2500);
  write_ok(RegFailLimit, 2);
  resume_run();
  set_scan_run(1'b1);
  for (int c = 0; c < NumChannels; c++) lock_enable[c] = 1'b1;
  lock_gap_lo  = 0;
  lock_gap_hi  = 100;
  lock_timeout = 300;

  for (int round = 0; round < 40; round++) begin
    int k;
    k = $urandom_range(NumConv - 1);
    case (round % 8)
      0: begin
        conv_fault[k]       = FaultStop;
        conv_fault_count[k] = 1 + $urandom_range(3);
      end
      1: conv_spurious(k);
      2: begin
        conv_fault[k]       = conv_fault_e'($urandom_range(int'(FaultSpuriousIn), int'(FaultLateEnd)));
        conv_fault_count[k] = 1;
      end
      3: begin
        set_run(1'b0);
        wait_cycles($urandom_range(200));
        set_run(1'b1);
      end
      4: begin
        set_scan_run(1'b0);
        wait_cycles($urandom_range(200));
        set_scan_run(1'b1);
      end
      5: begin
        logic [DataW-1:0] status;
        reg_read(RegStatus, status);
        if (status[23:16] != 0) write_ok(RegCommand, DataW'(status[23:16]));
      end
      6: conv_idle_end_rate[k] = (conv_idle_end_rate[k] == 0) ? 100 : 0;
      default: conv_fault_percent[k] = (conv_fault_percent[k] == 0) ? 10 : 0;
    endcase
    wait_cycles(300 + $urandom_range(600));
  end
  for (int k = 0; k < NumConv; k++) begin
    conv_fault[k]         = FaultNone;
    conv_fault_count[k]   = 0;
    conv_fault_percent[k] = 0;
    conv_idle_end_rate[k] = 0;
  end
  for (int c = 0; c < NumChannels; c++) lock_enable[c] = 1'b0;
  stop_and_drain(drain_limit());

  stuck = 0;
  foreach (watch_tag_open[t]) if (watch_tag_open[t] != 0) stuck++;
  expect_true(stuck == 0, $sformatf("%0d tags with a request never answered", stuck));
  expect_true(watch_xfers == watch_rsps, $sformatf("%0d requests transferred, %0d responses", watch_xfers,
                                                   watch_rsps));
  expect_true(u_sb.safety_open() == 0, "dispatched entries without a sample");
  $display("SUMMARY target_once: %0d lock requests, %0d responses (%0d with the error flag), %0d safety samples (%0d with the error flag), %0d spurious ends, none owed",
           watch_xfers, watch_rsps, u_sb.lock_error_responses(), u_sb.safety_samples(),
           u_sb.safety_error_samples(), u_sb.spurious_seen());
  lock_hold = 1'b0;
endtask

// Timeout: abort in cycle s + w_max + 1 and its error result within
// NumConv + 11 cycles of the abort, under load
task automatic test_target_timeout();
  int worst;
  int count;
  int exact;
  wait_init();
  setup_standard(0, 16);
  pause_run();
  write_ok(RegFailLimit, 255);
  for (int k = 0; k < NumConv; k++) set_window(k, 24, 60 + 37 * k);
  write_ok(RegScanPeriod, 800);
  resume_run();
  set_scan_run(1'b1);
  for (int c = 0; c < NumChannels; c++) lock_enable[c] = 1'b1;
  lock_gap_lo  = 0;
  lock_gap_hi  = 20;
  lock_timeout = 1_000_000;
  worst = 0;
  count = 0;
  exact = 0;
  log_clear();
  log_on = 1'b1;
  for (int round = 0; round < 8 * NumConv; round++) begin
    int k;
    k = round % NumConv;
    conv_fault[k]       = FaultStop;
    conv_fault_count[k] = 1;
    wait_cycles(2 * window_max_tb[k] + 100);
  end
  for (int c = 0; c < NumChannels; c++) lock_enable[c] = 1'b0;
  wait_cycles(400);
  log_on = 1'b0;

  // Each abort against its start, then the first error output after it
  for (int k = 0; k < NumConv; k++) begin
    for (int i = 0; i < log_abort[k].size(); i++) begin
      longint abort_cycle;
      longint started;
      abort_cycle = log_abort[k][i];
      started     = -1;
      for (int j = 0; j < log_start[k].size(); j++) if (log_start[k][j] < abort_cycle) started = log_start[k][j];
      if (abort_cycle == started + window_max_tb[k] + 1) exact++;
      count++;
    end
  end
  worst = int'(u_sb.worst_result_latency());
  expect_true(count >= 8 * NumConv, $sformatf("%0d aborts of %0d stopped conversions", count, 8 * NumConv));
  expect_true(exact == count, $sformatf("%0d of %0d aborts in cycle s + w_max + 1", exact, count));
  expect_true(worst <= NumConv + 11, $sformatf("result latency %0d, target %0d", worst, NumConv + 11));
  $display("SUMMARY target_timeout: %0d of %0d aborts in cycle s + w_max + 1 (w_max 60 to %0d), every result including the error results within %0d cycles of its end or abort (target NumConv + 11 = %0d)",
           exact, count, 60 + 37 * (NumConv - 1), worst, NumConv + 11);
endtask

// Lock latency against the bound, q measured at the ports for each response
int     latency_k;
int     latency_share;
int     latency_job;
int     latency_checked;
real    latency_worst_ratio;
int     latency_worst_q;
int     latency_worst;
int     latency_q_max;
longint latency_xfer [64];
int     latency_q    [64];
bit     latency_wait [64];

always @(posedge clk_i) begin
  if (latency_k >= 0 && out_of_reset()) begin
    // A job leaves the queue when its converter starts it
    if (conv_start_o[latency_k] === 1'b1) begin
      for (int c = 0; c < NumChannels; c++) begin
        if (latency_wait[c] && route_conv_tb[c] == latency_k &&
            route_mux_tb[c] == int'(conv_sel_o[latency_k])) latency_wait[c] = 1'b0;
      end
    end
    if (lock_rsp_valid_o === 1'b1) begin
      int c;
      c = int'(lock_rsp_tag_o) >> 2;
      if (c < NumChannels && route_conv_tb[c] == latency_k && latency_xfer[c] >= 0) begin
        int  q;
        int  bound;
        int  latency;
        q       = latency_q[c];
        bound   = (q + 2 + (q + 1 + latency_share - 1) / latency_share) * latency_job + NumConv + 14;
        latency = int'(cycle - latency_xfer[c]);
        if (latency > bound) begin
          fail($sformatf("channel %0d answered %0d cycles after its transfer, bound %0d with q %0d", c,
                         latency, bound, q));
        end
        latency_checked++;
        if (real'(latency) / real'(bound) > latency_worst_ratio) begin
          latency_worst_ratio = real'(latency) / real'(bound);
          latency_worst_q     = q;
          latency_worst       = latency;
        end
        latency_xfer[c] = -1;
        latency_wait[c] = 1'b0;
      end
    end
    if (lock_req_valid_i === 1'b1 && lock_req_ready_o === 1'b1) begin
      int c;
      int q;
      c = int'(lock_req_chan_i);
      if (c < NumChannels && route_conv_tb[c] == latency_k) begin
        q = 0;
        for (int other = 0; other < NumChannels; other++) if (latency_wait[other]) q++;
        latency_xfer[c] = cycle;
        latency_q[c]    = q;
        latency_wait[c] = 1'b1;
        if (q > latency_q_max) latency_q_max = q;
      end
    end
  end
end

initial latency_k = -1;

task automatic test_target_latency();
  wait_init();
  setup_standard(1, 16);
  for (int share = 1; share <= 3; share += 2) begin
    pause_run();
    write_ok(RegLockShare, share);
    write_ok(RegScanPeriod, 1500);
    resume_run();
    set_scan_run(1'b1);
    latency_k           = $urandom_range(NumConv - 1);
    latency_share       = share;
    latency_job         = job_time(latency_k, 16, 1);
    latency_checked     = 0;
    latency_worst_ratio = 0.0;
    latency_q_max       = 0;
    for (int c = 0; c < 64; c++) begin
      latency_xfer[c] = -1;
      latency_wait[c] = 1'b0;
    end
    for (int c = 0; c < NumChannels; c++) lock_enable[c] = 1'b1;
    lock_gap_lo  = 0;
    lock_gap_hi  = 30;
    lock_timeout = 1_000_000;
    wait_cycles(30000);
    for (int c = 0; c < NumChannels; c++) lock_enable[c] = 1'b0;
    wait_cycles(3000);
    set_scan_run(1'b0);
    expect_true(latency_checked > 100, $sformatf("only %0d responses checked", latency_checked));
    $display("SUMMARY target_latency: LOCK_SHARE %0d, converter %0d, J %0d: %0d responses within (q + 2 + ceil((q + 1) / LOCK_SHARE)) J + NumConv + 14, q up to %0d, worst %0d cycles at q %0d (%0.2f of its bound)",
             share, latency_k, latency_job, latency_checked, latency_q_max, latency_worst,
             latency_worst_q, latency_worst_ratio);
    latency_k = -1;
  end
endtask

// Scan: default size and register values, every lock channel requesting
// continuously, no late pass; each pass's last start within the scan bound
task automatic test_target_scan();
  int     per_conv [NumConv];
  int     m;
  int     bound;
  int     job;
  int     worst;
  int     passes;
  longint pass_start;
  bit     laser_input [NumConv][NumInputs];
  wait_init();
  foreach (per_conv[k]) per_conv[k] = 0;
  foreach (laser_input[k, i]) laser_input[k][i] = 1'b0;
  begin
    int next_input [NumConv];
    foreach (next_input[k]) next_input[k] = 0;
    for (int src = 0; src < 192; src++) begin
      int k;
      if (!source_present(src)) continue;
      k = src % NumConv;
      set_route(src, 1'b1, k, next_input[k], 0);
      if (src >= 64) begin
        per_conv[k]++;
        laser_input[k][next_input[k]] = 1'b1;
      end
      next_input[k]++;
    end
  end
  for (int laser = 0; laser < NumLasers; laser++) begin
    set_scan(laser, laser, 1'b0);
    set_scan(NumLasers + laser, laser, 1'b1);
  end
  write_ok(RegScanLength, 2 * NumLasers);
  set_run(1'b1);
  for (int c = 0; c < NumChannels; c++) lock_enable[c] = 1'b1;
  lock_gap_lo  = 0;
  lock_gap_hi  = 0;
  lock_timeout = 1_000_000;
  wait_cycles(4500);

  log_clear();
  log_on = 1'b1;
  set_scan_run(1'b1);
  pass_start = access_cycle();
  passes     = 4;
  wait_cycles(passes * 45000);
  log_on = 1'b0;
  set_scan_run(1'b0);
  for (int c = 0; c < NumChannels; c++) lock_enable[c] = 1'b0;

  m   = 0;
  job = 0;
  for (int k = 0; k < NumConv; k++) begin
    if (per_conv[k] > m) m = per_conv[k];
    if (job_time(k, 16, 0) > job) job = job_time(k, 16, 0);
  end
  bound = (m * 2 + 1) * job;
  worst = 0;
  for (int pass = 0; pass < passes; pass++) begin
    longint from;
    from = pass_start + pass * 45000;
    for (int k = 0; k < NumConv; k++) begin
      int taken;
      taken = 0;
      for (int i = 0; i < log_start[k].size(); i++) begin
        if (log_start[k][i] >= from && log_start[k][i] < from + 45000 && laser_input[k][log_sel[k][i]]) begin
          taken++;
          if (log_start[k][i] - from > worst) worst = int'(log_start[k][i] - from);
        end
      end
      expect_true(taken == per_conv[k], $sformatf("pass %0d: converter %0d took %0d of %0d entries", pass, k,
                                                  taken, per_conv[k]));
    end
  end
  expect_true(worst <= bound, $sformatf("last entry of a pass started %0d cycles after its start, bound %0d",
                                        worst, bound));
  expect_count(RegOverruns, 0, "no late pass");
  expect_event(EvOverrun, 1'b0, "no OVERRUN event");
  $display("SUMMARY target_scan: default size and registers, %0d lock channels requesting continuously, %0d passes, last entry started within %0d cycles of its pass start, scan bound (m (LOCK_SHARE + 1) + 1) J = %0d (m %0d, J %0d), 0 late passes",
           NumChannels, passes, worst, bound, m, job);
endtask

// Calibration: every sample equal to the formula, extremes included
task automatic test_target_calibration();
  longint prior;
  wait_init();
  setup_standard(2, 16);
  pause_run();
  for (int src = 0; src < 192; src++) begin
    if (!source_present(src)) continue;
    case (src % 6)
      0: set_cal(src, $urandom_range(400) - 200, 'h3000 + $urandom_range('h2000));
      1: set_cal(src, -1, 'hFFFF);
      2: set_cal(src, 32767, $urandom_range('hFFFF));
      3: set_cal(src, -32768, 'hFFFF);
      4: set_cal(src, $urandom_range('hFFFF), $urandom_range('hFFFF));
      default: ;
    endcase
    if (src % 5 == 0) source_set(src, real'(AdcMax) + 40.0);
    if (src % 5 == 1) source_set(src, -40.0);
  end
  write_ok(RegScanPeriod, 2000);
  resume_run();
  clear_counts();
  cal_watch_start();
  set_scan_run(1'b1);
  for (int c = 0; c < NumChannels; c++) lock_enable[c] = 1'b1;
  lock_gap_lo  = 0;
  lock_gap_hi  = 40;
  lock_timeout = 1_000_000;
  prior = u_sb.lock_responses() + u_sb.safety_samples();
  wait_cycles(40000);
  for (int c = 0; c < NumChannels; c++) lock_enable[c] = 1'b0;
  set_scan_run(1'b0);
  wait_cycles(500);
  expect_true(u_sb.lock_responses() + u_sb.safety_samples() - prior > 1000, "too few samples compared");
  expect_true(u_sb.lock_error_responses() == 0 && u_sb.safety_error_samples() == 0, "error results");
  cal_watch_finish("target_calibration");
  $display("SUMMARY target_calibration: %0d lock responses and %0d safety samples at AdcW %0d compared with the formula, offsets and gains at their extremes and means at 0 and full scale",
           u_sb.lock_responses(), u_sb.safety_samples(), AdcW);
endtask

// APB: no wait states on global registers, at most NumConv + 2 on
// calibration reads, under full load
task automatic test_target_apb();
  int worst_global;
  int worst_cal;
  int worst_table;
  int count;
  logic [DataW-1:0] data;
  bit               error;
  int               waits;
  wait_init();
  setup_standard(0, 16);
  write_ok(RegScanPeriod, 1000);
  set_scan_run(1'b1);
  for (int c = 0; c < NumChannels; c++) lock_enable[c] = 1'b1;
  lock_gap_lo  = 0;
  lock_gap_hi  = 0;
  lock_timeout = 1_000_000;
  wait_cycles(500);
  worst_global = 0;
  worst_cal    = 0;
  worst_table  = 0;
  count        = 0;
  for (int round = 0; round < 3000; round++) begin
    logic [ApbAddrW-1:0] addr;
    int                  kind;
    kind = round % 4;
    case (kind)
      0: addr = ReadAddrs[$urandom_range(23)];
      1: addr = cal_addr($urandom_range(255));
      2: addr = route_addr($urandom_range(NumChannels - 1));
      default: addr = scan_addr($urandom_range(127));
    endcase
    apb_access(1'b0, addr, '0, 4'h0, data, error, waits);
    count++;
    case (kind)
      0: if (waits > worst_global) worst_global = waits;
      1: if (waits > worst_cal) worst_cal = waits;
      default: if (waits > worst_table) worst_table = waits;
    endcase
    if (round % 10 == 0) begin
      apb_access(1'b1, RegIrqEnable, DataW'($urandom), 4'hF, data, error, waits);
      if (waits > worst_global) worst_global = waits;
    end
  end
  for (int c = 0; c < NumChannels; c++) lock_enable[c] = 1'b0;
  set_scan_run(1'b0);
  expect_true(worst_global == 0 && worst_table == 0,
              $sformatf("global register %0d and window %0d wait states", worst_global, worst_table));
  expect_true(worst_cal <= NumConv + 2, $sformatf("calibration read %0d wait states", worst_cal));
  $display("SUMMARY target_apb: %0d accesses under full load, global registers and route and scan windows at most %0d wait states (target 0), calibration reads at most %0d (target NumConv + 2 = %0d)",
           count, (worst_global > worst_table) ? worst_global : worst_table, worst_cal, NumConv + 2);
endtask

// =============================================================================
// Range edges
// =============================================================================

function automatic longint ends_so_far();
  longint total;
  total = 0;
  for (int k = 0; k < NumConv; k++) total += conv_ends[k];
  return total;
endfunction

// One end of conversion on converter k in each of the next count cycles
task automatic ends_in_row(int k, int count);
  @(negedge clk_i);
  repeat (count) begin
    conv_spurious(k);
    @(negedge clk_i);
  end
endtask

// FAIL_LIMIT 255 reached by ends in a quiet period, more failures while
// FAILED, CONV_RESTART; then SPURIOUS_ENDS driven past 0xFFFF
task automatic test_saturation();
  int               k;
  int               chan;
  int               ends;
  int               cycles;
  longint           flood_start;
  longint           flood;
  longint           restart_cycle;
  longint           cleared;
  logic [DataW-1:0] count;
  wait_init();
  setup_standard(0, 16);
  pause_run();
  write_ok(RegFailLimit, 255);
  resume_run();
  k    = $urandom_range(NumConv - 1);
  chan = channel_on(k, 0);

  // Out of the reset quiet period of CONV_MAX 4,000
  while (cycle < first_cycle + 4100) wait_cycles(16);
  ask_good(chan, 2000, "good conversion, which clears the failure count");
  clear_counts();

  // Timeout, then 253 ends in its quiet period: 254 failures
  conv_fault[k]       = FaultStop;
  conv_fault_count[k] = 1;
  ask_error(chan, 1000, "timeout");
  ends_in_row(k, 253);
  expect_failed(k, 1'b0, "254 failures of FAIL_LIMIT 255");
  expect_event(EvFailed + k, 1'b0, "no FAILED event at 254 failures");

  // 255th failure
  ends_in_row(k, 1);
  expect_failed(k, 1'b1, "255 failures reach FAIL_LIMIT 255");
  expect_event(EvFailed + k, 1'b1, "FAILED event at 255 failures");

  // Failures past the count's largest value
  for (int block = 0; block < 3; block++) begin
    ends_in_row(k, 100);
    expect_failed(k, 1'b1, $sformatf("FAILED after %0d failures", 355 + 100 * block));
  end
  ask_error(chan, NumConv + 20, "request at the FAILED converter");
  ends = 253 + 1 + 300;
  expect_count(RegSpurious, ends, "SPURIOUS_ENDS counts every end in the quiet period");
  expect_count(RegTimeouts, 1, "TIMEOUTS counts the one abort");

  // CONV_RESTART returns through a quiet period with the count cleared
  wait_cycles(window_max_tb[k] + 16);
  restart(k);
  restart_cycle = access_cycle();
  expect_failed(k, 1'b0, "CONV_RESTART clears FAILED");
  ask_good(chan, 2000, "request after CONV_RESTART");
  expect_true(watch_start[k] >= restart_cycle + window_max_tb[k] - 1,
              $sformatf("first start in cycle %0d, CONV_RESTART in %0d with w_max %0d", watch_start[k],
                        restart_cycle, window_max_tb[k]));
  conv_fault[k]       = FaultStop;
  conv_fault_count[k] = 1;
  ask_error(chan, 1000, "timeout after CONV_RESTART");
  expect_failed(k, 1'b0, "one failure after CONV_RESTART");
  wait_converter_free(k);
  ask_good(chan, 2000, "request after the timeout");

  // Every converter idle, an end every cycle on each
  write_ok(RegSpurious, 0);
  expect_count(RegSpurious, 0, "SPURIOUS_ENDS cleared");
  cycles = 'hFFFF / NumConv + 256;
  flood_start = ends_so_far();
  for (int m = 0; m < NumConv; m++) conv_idle_end_rate[m] = 100_000;
  wait_cycles(cycles);
  reg_read(RegSpurious, count);
  expect_true(count == 32'hFFFF, $sformatf("SPURIOUS_ENDS read %0h after %0d ends, saturates at 0xFFFF", count,
                                           ends_so_far() - flood_start));
  wait_cycles(8192);
  reg_read(RegSpurious, count);
  expect_true(count == 32'hFFFF, $sformatf("SPURIOUS_ENDS read %0h with ends still coming", count));
  expect_event(EvSpurious, 1'b1, "SPURIOUS event");

  // Cleared while ends still come, then counting again
  write_ok(RegSpurious, 0);
  cleared = access_cycle();
  wait_cycles(8);
  reg_read(RegSpurious, count);
  expect_true(count > 0 && count <= NumConv * (cycle - cleared + 1),
              $sformatf("SPURIOUS_ENDS read %0h %0d cycles after the clear", count, cycle - cleared));
  for (int m = 0; m < NumConv; m++) conv_idle_end_rate[m] = 0;
  flood = ends_so_far() - flood_start;
  wait_cycles(8);
  write_ok(RegSpurious, 0);
  for (int i = 0; i < 3; i++) begin
    for (int m = 0; m < NumConv; m++) conv_spurious(m);
    wait_cycles(5);
  end
  expect_count(RegSpurious, 3 * NumConv, "SPURIOUS_ENDS counts again after the clear");
  $display("SUMMARY saturation: converter %0d FAILED at the 255th consecutive failure of FAIL_LIMIT 255, still FAILED after 555, back through a quiet period of %0d cycles after CONV_RESTART; SPURIOUS_ENDS reached and held 0xFFFF through %0d ends on %0d converters and counted again after a clear",
           k, window_max_tb[k], flood, NumConv);
endtask

// MUX bits at and above MuxW are masked; a pass of SCAN_LENGTH 0 ends at once
task automatic test_edges();
  int               k;
  int               src;
  int               top_input;
  int               old_input;
  int               used_input;
  int               data;
  bit               error;
  longint           latency;
  longint           samples;
  wait_init();
  setup_standard(0, 16);
  pause_run();

  // Route with MUX 0x3F
  src       = NumChannels - 1;
  k         = route_conv_tb[src];
  top_input = NumInputs - 1;
  old_input = route_mux_tb[src];
  for (int other = 0; other < 192; other++) begin
    if (other != src && source_present(other) && route_en_tb[other] && route_conv_tb[other] == k &&
        route_mux_tb[other] == top_input) begin
      set_route(other, 1'b0, k, top_input, 0);
    end
  end
  mux_wire[k][old_input] = -1;
  set_route(src, 1'b1, k, 'h3F, 0);
  read_expect(route_addr(src), route_word(1'b1, k, top_input, 0), '1,
              "MUX bits at and above MuxW read as zero, parity good");
  source_set(src, 0.85 * real'(AdcMax));
  resume_run();
  wait_converter_free(k);
  ask(src, 2000, error, data, latency);
  used_input = watch_start_sel[k];
  expect_true(!error, "request on the masked route answered with the error flag");
  expect_true(used_input == top_input,
              $sformatf("conversion on input %0d, masked MUX is %0d", used_input, top_input));
  expect_true(abs_int(data - int'(0.85 * real'(AdcMax))) <= 8,
              $sformatf("sample %0d of a source at %0d", data, int'(0.85 * real'(AdcMax))));
  expect_count(RegParityErrs, 0, "no parity failure on the masked route");

  // SCAN_LENGTH 0 with SCAN_PERIOD 1, then 0
  samples = safe_count;
  clear_counts();
  for (int round = 0; round < 2; round++) begin
    set_scan_run(1'b0);
    write_ok(RegScanLength, 0);
    write_ok(RegScanPeriod, 1 - round);
    set_scan_run(1'b1);
    wait_cycles(3000);
    ask_good(channel_on(k, 0), 2000, "request while empty passes run");
    expect_true(safe_count == samples, $sformatf("%0d safety samples from passes of SCAN_LENGTH 0",
                                                 safe_count - samples));
    expect_count(RegOverruns, 0, $sformatf("no late pass with SCAN_PERIOD %0d", 1 - round));
    expect_event(EvOverrun, 1'b0, "no OVERRUN event");
    expect_count(RegScanErrors, 0, "no error sample");
  end

  // Two entries under the same registers do make samples
  set_scan_run(1'b0);
  write_ok(RegScanLength, 2);
  write_ok(RegScanPeriod, 3000);
  set_scan_run(1'b1);
  wait_cycles(3500);
  set_scan_run(1'b0);
  wait_cycles(400);
  expect_true(safe_count - samples >= 2, $sformatf("%0d safety samples from passes of SCAN_LENGTH 2",
                                                   safe_count - samples));
  $display("SUMMARY edges: route of source %0d written with MUX 3F read back %0h and converted on input %0d (sample %0d); SCAN_LENGTH 0 with SCAN_PERIOD 1 and 0 for 3,000 cycles each gave 0 samples and 0 overruns, SCAN_LENGTH 2 then gave %0d samples",
           src, top_input, used_input, data, safe_count - samples);
endtask

// =============================================================================
// Second calibration formula
// =============================================================================

typedef struct {
  int mean;
  int offset;
  int gain;
} cal_point_t;

int cal_corner_means   [4] = '{0, 1, AdcMax - 1, AdcMax};
int cal_corner_offsets [6] = '{-32768, -32767, -1, 0, 1, 32767};
int cal_corner_gains   [6] = '{0, 1, 'h3FFF, 'h4000, 'h4001, 'hFFFF};
int cal_rounding_checked;

// Model and second formula on one point. When the product lies on a rounding
// step or one code to either side of it (8191 to 8193 modulo 16384), an
// unclamped sample is also checked against the plain product.
function automatic void cal_agree(cal_point_t point);
  cal_ref_t mine;
  int       theirs;
  bit       their_clamp;
  longint   product;
  longint   residue;
  longint   gap;
  mine   = cal_ref(point.mean, 16'(point.offset), 16'(point.gain));
  theirs = u_sb.model.calibrate(point.mean, point.offset, point.gain, their_clamp);
  expect_true(mine.sample == theirs && mine.clamped == their_clamp,
              $sformatf("mean %0d offset %0d gain %04h: model %0d clamped %b, second formula %0d clamped %b",
                        point.mean, point.offset, point.gain, theirs, their_clamp, mine.sample,
                        mine.clamped));
  product = (longint'(point.mean) - longint'(point.offset)) * longint'(point.gain);
  residue = ((product % 16384) + 16384) % 16384;
  if (mine.clamped || residue < 8191 || residue > 8193) return;
  gap = 16384 * longint'(mine.sample) - product;
  cal_rounding_checked++;
  expect_true(gap == ((residue == 8191) ? -8191 : 16384 - residue),
              $sformatf("mean %0d offset %0d gain %04h: product %0d rounds to %0d", point.mean,
                        point.offset, point.gain, product, mine.sample));
endfunction

// A difference in the full range whose product with the gain is step modulo
// 16384, with found clear when there is none. Choice 0 gives the lowest such
// difference, 1 the highest and 2 a random one.
function automatic longint cal_step_difference(int gain, int step, int choice, output bit found);
  longint odd;
  longint modulus;
  longint inverse;
  longint first;
  longint last;
  longint lowest;
  longint highest;
  int     twos;
  found = 1'b0;
  if (gain % 16384 == 0) return 0;
  odd  = gain;
  twos = 0;
  while (odd % 2 == 0) begin
    odd = odd / 2;
    twos++;
  end
  if (step % (1 << twos) != 0) return 0;
  modulus = 16384 >> twos;

  // Inverse of an odd number modulo a power of two by Newton's iteration
  inverse = odd;
  repeat (4) inverse = (inverse * (2 - odd * inverse)) & (modulus - 1);
  first = ((step >> twos) * inverse) & (modulus - 1);

  lowest  = -32767;
  highest = AdcMax + 32768;
  first   = lowest + (((first - lowest) % modulus) + modulus) % modulus;
  last    = first + modulus * ((highest - first) / modulus);
  found   = 1'b1;
  case (choice)
    0: return first;
    1: return last;
    default: return first + modulus * longint'($urandom_range(int'((last - first) / modulus)));
  endcase
endfunction

// Mean and offset of a difference, the mean drawn from those that allow it
function automatic cal_point_t cal_split(longint difference, int gain);
  cal_point_t point;
  longint     low;
  longint     high;
  low          = (difference - 32768 > 0) ? difference - 32768 : 0;
  high         = (difference + 32767 < AdcMax) ? difference + 32767 : AdcMax;
  point.mean   = int'(low) + $urandom_range(int'(high - low));
  point.offset = point.mean - int'(difference);
  point.gain   = gain;
  return point;
endfunction

function automatic cal_point_t cal_step_point(int step);
  longint difference;
  int     gain;
  bit     found;
  do begin
    gain       = $urandom_range(1, 'hFFFF);
    difference = cal_step_difference(gain, step, 2, found);
  end while (!found);
  return cal_split(difference, gain);
endfunction

function automatic cal_point_t cal_random_point();
  cal_point_t point;
  point.mean   = $urandom_range(AdcMax);
  point.offset = $urandom_range('hFFFF) - 32768;
  point.gain   = $urandom_range('hFFFF);
  return point;
endfunction

// The model's formula against the second one, then corners and rounding
// steps through the block, each source on a constant code with no noise
task automatic test_cal_formulas();
  cal_point_t corners [$];
  cal_point_t placed  [192];
  int         halves;
  int         nears;
  int         randoms;
  int         used;
  int         corner_sources;
  bit         found;

  // Corners
  foreach (cal_corner_means[i]) begin
    foreach (cal_corner_offsets[j]) begin
      foreach (cal_corner_gains[g]) begin
        corners.push_back('{cal_corner_means[i], cal_corner_offsets[j], cal_corner_gains[g]});
      end
    end
  end
  foreach (corners[i]) cal_agree(corners[i]);

  // Every gain with a product on a rounding step, at the lowest, the highest
  // and a random difference, and each odd gain one code to either side
  halves = 0;
  nears  = 0;
  for (int gain = 1; gain <= 'hFFFF; gain++) begin
    for (int choice = 0; choice < 3; choice++) begin
      longint difference;
      difference = cal_step_difference(gain, 8192, choice, found);
      if (!found) continue;
      expect_true(((difference * gain) % 16384 + 16384) % 16384 == 8192,
                  $sformatf("gain %04h: difference %0d is not on a rounding step", gain, difference));
      cal_agree(cal_split(difference, gain));
      halves++;
    end
    if (gain % 2 == 1) begin
      for (int step = 8191; step <= 8193; step += 2) begin
        cal_agree(cal_split(cal_step_difference(gain, step, 2, found), gain));
        nears++;
      end
    end
  end

  // Random points
  randoms = 200_000;
  for (int i = 0; i < randoms; i++) cal_agree(cal_random_point());
  $display("SUMMARY cal_formulas: model and second formula agree on %0d corners, %0d products on a rounding step, %0d one code beside one and %0d random points at AdcW %0d, and %0d unclamped samples on or beside a step equal the plain product's rounding",
           corners.size(), halves, nears, randoms, AdcW, cal_rounding_checked);

  // Corners on the first sources, rounding steps on the others
  wait_init();
  setup_standard(3, 16);
  for (int k = 0; k < NumConv; k++) conv_noise[k] = 0.0;
  pause_run();
  used           = 0;
  corner_sources = 0;
  for (int src = 0; src < 192; src++) begin
    if (!source_present(src)) continue;
    if (used < corners.size()) begin
      placed[src] = corners[used];
      corner_sources++;
    end else begin
      placed[src] = cal_step_point(8191 + used % 3);
    end
    used++;
    source_set(src, real'(placed[src].mean));
    set_cal(src, placed[src].offset, placed[src].gain);
  end
  write_ok(RegScanPeriod, 20_000);
  resume_run();
  clear_counts();
  cal_watch_start();

  // Lock traffic on every channel and repeated passes
  set_scan_run(1'b1);
  for (int c = 0; c < NumChannels; c++) lock_enable[c] = 1'b1;
  lock_gap_lo  = 0;
  lock_gap_hi  = 40;
  lock_timeout = 1_000_000;
  wait_cycles(60_000);
  for (int c = 0; c < NumChannels; c++) lock_enable[c] = 1'b0;
  set_scan_run(1'b0);
  cal_watch_finish("cal_formulas");

  // Every source delivered its own mean
  for (int src = 0; src < 192; src++) begin
    if (!source_present(src)) continue;
    expect_true(cal_watch_good[src] > 0 && cal_watch_lowest[src] == placed[src].mean &&
                cal_watch_highest[src] == placed[src].mean,
                $sformatf("source %0d: %0d samples with means %0d to %0d, placed at %0d", src,
                          cal_watch_good[src], cal_watch_lowest[src], cal_watch_highest[src],
                          placed[src].mean));
  end
  $display("SUMMARY cal_formulas: %0d sources through the block, %0d on corners and %0d on or beside rounding steps, every one delivered",
           used, corner_sources, used - corner_sources);
endtask
